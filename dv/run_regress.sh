#!/usr/bin/env bash
# Run every listed test and summarize
set -u
out=${OUT_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
sim_run=${SIM_RUN:?SIM_RUN must name the simulation hook}
mkdir -p "$out"

large=(-GDATA_W=256 -GNUM_RD=96 -GNUM_WR=64 -GNUM_REGIONS=32)
small=(-GDATA_W=128 -GNUM_RD=48 -GNUM_WR=32 -GNUM_REGIONS=16)

# Collect test runs
runs=$(cat dv/tests/cases/*.list | sed -e 's/#.*//' -e '/^[[:space:]]*$/d')
if [ -z "$runs" ]; then
  echo "no tests listed"
  exit 1
fi

# Run one line of a list
run_one() {
  set -- $1
  local test=$1 build=$2 seed=$3
  local randinit=0 params
  case "$build" in
    *+randinit) randinit=1 ;;
  esac
  case "${build%%+*}" in
    large) params=("${large[@]}") ;;
    small) params=("${small[@]}") ;;
    *) echo "RESULT $test $build $seed FAIL unknown build"; return ;;
  esac
  local log="$out/${test}_${build}_${seed}.log"
  if timeout 1200 "$sim_run" "$log" "$test" "$seed" "$randinit" "${params[@]}" &&
     grep -q "TEST $test PASS" "$log"; then
    echo "RESULT $test $build $seed PASS"
  else
    echo "RESULT $test $build $seed FAIL see $log"
  fi
}
export -f run_one
export out sim_run
export large_s="${large[*]}" small_s="${small[*]}"

results=$(printf '%s\n' "$runs" | while read -r line; do printf '%s\0' "$line"; done |
  xargs -0 -P "$jobs" -I{} bash -c 'large=($large_s); small=($small_s); run_one "$1"' _ {})
echo "$results" | sort

# Judge against the expected outcome
status=0
while read -r test build seed expect reason; do
  got=$(echo "$results" | awk -v t="$test" -v b="$build" -v s="$seed" '$2==t && $3==b && $4==s {print $5}')
  if [ -z "$got" ]; then
    echo "MISSING $test $build $seed"
    status=1
  elif [ "$expect" = "pass" ] && [ "$got" != "PASS" ]; then
    echo "FAILED $test $build $seed"
    status=1
  elif [ "$expect" = "known-fail" ] && [ "$got" = "PASS" ]; then
    echo "UNEXPECTED PASS $test $build $seed (listed as known failure: $reason)"
  elif [ "$expect" = "known-fail" ]; then
    echo "KNOWN FAILURE $test $build $seed: $reason"
  fi
done <<< "$runs"

total=$(echo "$results" | grep -c '^RESULT')
passed=$(echo "$results" | grep -c ' PASS$')
echo "tests run: $total, passed: $passed"
exit $status

#!/usr/bin/env bash
# Run every listed test and summarize
set -u
out=${OUT_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
sim_run=${SIM_RUN:?SIM_RUN must name the simulation hook}
sim_mmu_run=${SIM_MMU_RUN:-}
sim_hn_run=${SIM_HN_RUN:-tools/sim_hn_run.sh}
sim_hn_chain_run=${SIM_HN_CHAIN_RUN:-tools/sim_hn_chain_run.sh}
mkdir -p "$out"

large=(-GDATA_W=256 -GNUM_RD=96 -GNUM_WR=64 -GNUM_REGIONS=32)
small=(-GDATA_W=128 -GNUM_RD=48 -GNUM_WR=32 -GNUM_REGIONS=16)
mmu_large=(-GDATA_W=256 -GID_W=8 -GNUM_TLB=64 -GNUM_WC=32 -GNUM_WALK=4 -GNUM_AR=16 -GNUM_AW=16 -GNUM_IDT=16 -GNUM_CTX=8)
mmu_small=(-GDATA_W=128 -GID_W=8 -GNUM_TLB=32 -GNUM_WC=16 -GNUM_WALK=2 -GNUM_AR=8 -GNUM_AW=8 -GNUM_IDT=8 -GNUM_CTX=8)
hn_large=(-GDATA_W=256 -GNUM_IO=2 -GNUM_CPU=4 -GNUM_HT=128 -GNUM_EVT=8 -GSF_SETS=2048 -GSF_WAYS=8)
hn_small=(-GDATA_W=128 -GNUM_IO=1 -GNUM_CPU=2 -GNUM_HT=64 -GNUM_EVT=4 -GSF_SETS=2048 -GSF_WAYS=4)

# Bridge above the home node: the bridge's parameters, then the home's with an HN_ prefix
hn_chain_large=(-GDATA_W=256 -GNUM_RD=96 -GNUM_WR=64 -GNUM_REGIONS=32
                -GHN_NUM_IO=2 -GHN_NUM_CPU=4 -GHN_NUM_HT=128 -GHN_NUM_EVT=8 -GHN_SF_SETS=2048 -GHN_SF_WAYS=8)
hn_chain_small=(-GDATA_W=128 -GNUM_RD=48 -GNUM_WR=32 -GNUM_REGIONS=16
                -GHN_NUM_IO=1 -GHN_NUM_CPU=2 -GHN_NUM_HT=64 -GHN_NUM_EVT=4 -GHN_SF_SETS=2048 -GHN_SF_WAYS=4)

# Collect test runs, from every list unless TEST_LISTS names some
runs=$(cat ${TEST_LISTS:-dv/tests/cases/*.list} | sed -e 's/#.*//' -e '/^[[:space:]]*$/d')
if [ -z "$runs" ]; then
  echo "no tests listed"
  exit 1
fi

# Leave out the runs that make coverage runs in Verilator, when both are called together. Coverage
# judges them against their lists as this script does. Runs from a random initial state stay here,
# because only the simulator runs them in four states, where an unknown value shows.
if [ "${LEAVE_TO_COVERAGE:-0}" = "1" ]; then
  if ! handed=$(dv/coverage/run.sh --list); then
    echo "cannot read the runs of make coverage"
    exit 1
  fi
  listed=$(printf '%s\n' "$runs" | wc -l)
  runs=$(printf '%s\n' "$runs" | awk 'NR == FNR {left[$1 " " $2 " " $3] = 1; next} $2 ~ /\+randinit$/ || !(($1 " " $2 " " $3) in left)' \
    <(printf '%s\n' "$handed") -)
  kept=$(printf '%s\n' "$runs" | sed '/^$/d' | wc -l)
  echo "left $((listed - kept)) of $listed listed runs to make coverage, which runs them in Verilator and judges them"
  if [ "$kept" -eq 0 ]; then
    echo "tests run: 0, passed: 0"
    exit 0
  fi
fi

# Name every file of both tops once for the chain tests, which put the MMU above the bridge
awk '!seen[$0]++' rtl/clb.f rtl/clb_mmu.f >"$out/chain_rtl.f"

# Name every file of the bridge and the home node once for the tests that put the bridge above the home
awk '!seen[$0]++' rtl/clb.f rtl/clb_hn.f >"$out/hn_chain_rtl.f"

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
    mmu_large) params=("${mmu_large[@]}") ;;
    mmu_small) params=("${mmu_small[@]}") ;;
    hn_large) params=("${hn_large[@]}") ;;
    hn_small) params=("${hn_small[@]}") ;;
    hn_chain_large) params=("${hn_chain_large[@]}") ;;
    hn_chain_small) params=("${hn_chain_small[@]}") ;;
    *) echo "RESULT $test $build $seed FAIL unknown build"; return ;;
  esac
  local log="$out/${test}_${build}_${seed}.log"
  # MMU builds run the MMU testbench, or the bridge below the MMU for the chain tests
  local run=("$sim_run" "$log" "$test" "$seed" "$randinit" "${params[@]}")
  case "$build" in
    mmu_*)
      if [ -z "$sim_mmu_run" ]; then
        echo "RESULT $test $build $seed FAIL SIM_MMU_RUN names no simulation hook"
        return
      fi
      case "$test" in
        mmu_chain*) run=("$sim_mmu_run" "$log" clb_mmu_chain_tb "$test" "$seed" "$randinit"
                         "$out/chain_rtl.f:dv/mmu/clb_mmu_chain_tb.f" "${params[@]}") ;;
        *) run=("$sim_mmu_run" "$log" clb_mmu_tb "$test" "$seed" "$randinit" rtl/clb_mmu.f:dv/mmu/clb_mmu_tb.f
                "${params[@]}") ;;
      esac
      ;;

    # Bridge above the home node
    hn_chain_*)
      if [ -z "$sim_hn_chain_run" ]; then
        echo "RESULT $test $build $seed FAIL SIM_HN_CHAIN_RUN names no simulation hook"
        return
      fi
      run=("$sim_hn_chain_run" "$log" clb_hn_chain_tb "$test" "$seed" "$randinit"
           "$out/hn_chain_rtl.f:dv/hn/clb_hn_chain_tb.f" "${params[@]}")
      ;;

    # Home node alone
    hn_large* | hn_small*)
      run=("$sim_hn_run" "$log" clb_hn_tb "$test" "$seed" "$randinit" rtl/clb_hn.f:dv/hn/clb_hn_tb.f "${params[@]}")
      ;;
  esac
  local ok=0
  if timeout 1200 "${run[@]}" && grep -q "TEST $test PASS" "$log" && ! grep -q "TEST $test FAIL" "$log"; then
    ok=1
  fi

  # CPU seconds of the run, from the shell's account of its children
  local cpu
  times >"$log.cpu"
  cpu=$(awk 'NR == 2 {split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] + 0.5}' "$log.cpu")
  if [ "$ok" = 1 ]; then
    echo "RESULT $test $build $seed PASS ${cpu}s"
  else
    echo "RESULT $test $build $seed FAIL ${cpu}s see $log"
  fi
}
export -f run_one
export out sim_run sim_mmu_run
export large_s="${large[*]}" small_s="${small[*]}" mmu_large_s="${mmu_large[*]}" mmu_small_s="${mmu_small[*]}"
export sim_hn_chain_run hn_chain_large_s="${hn_chain_large[*]}" hn_chain_small_s="${hn_chain_small[*]}"
export sim_hn_run hn_large_s="${hn_large[*]}" hn_small_s="${hn_small[*]}"

results=$(printf '%s\n' "$runs" | while read -r line; do printf '%s\0' "$line"; done |
  xargs -0 -P "$jobs" -I{} bash -c 'large=($large_s); small=($small_s); mmu_large=($mmu_large_s);
    mmu_small=($mmu_small_s); hn_chain_large=($hn_chain_large_s); hn_chain_small=($hn_chain_small_s);
    hn_large=($hn_large_s); hn_small=($hn_small_s);
    run_one "$1"' _ {})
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
passed=$(echo "$results" | grep -c ' PASS [0-9]*s$')
mmu_seconds=$(echo "$results" | awk '$3 ~ /^mmu_/ {sub(/s$/, "", $6); t += $6} END {print t + 0}')
echo "tests run: $total, passed: $passed"
echo "MMU tests: $mmu_seconds CPU seconds in total"
hn_seconds=$(echo "$results" | awk '$3 ~ /^hn_(large|small)/ {sub(/s$/, "", $6); t += $6} END {print t + 0}')
echo "Home node tests: $hn_seconds CPU seconds in total"
exit $status

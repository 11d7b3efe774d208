#!/usr/bin/env bash
# Line, branch and cover point coverage in Verilator
set -u
cd "$(dirname "$0")/../.."
out=${1:-build/coverage}
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-$(( (jobs + 1) / 2 ))}
builds=${BUILDS:-large small}
mkdir -p "$out"

large=(-GDATA_W=256 -GNUM_RD=96 -GNUM_WR=64 -GNUM_REGIONS=32)
small=(-GDATA_W=128 -GNUM_RD=48 -GNUM_WR=32 -GNUM_REGIONS=16)

# Refuse to run without the tools
for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "coverage: missing tool $tool"
    exit 1
  fi
done

# Collect test runs and the tests that cannot run in Verilator. The MMU lists are left out
# because this script measures the bridge's coverage only.
runs=$(ls dv/tests/cases/*.list | grep -v '/mmu_[^/]*\.list$' | xargs cat | sed -e 's/#.*//' -e '/^[[:space:]]*$/d')
if [ -z "$runs" ]; then
  echo "coverage: no tests listed"
  exit 1
fi

# Run each test once per build, on its first listed seed, and leave the performance tests out,
# so that CI fits on two cores. The further seeds and the performance runs repeat the traffic
# of the random tests at length, and the simulator still runs all of them. COVERAGE_ALL=1 runs
# every listed entry.
if [ "${COVERAGE_ALL:-0}" != "1" ]; then
  listed=$(printf '%s\n' "$runs" | wc -l)
  runs=$(printf '%s\n' "$runs" | awk '$1 !~ /^perf_/ && !seen[$1 " " $2]++')
  echo "coverage: $(printf '%s\n' "$runs" | wc -l) of $listed listed runs (first seed of each test and build, no perf_ tests)"
fi
skips=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/coverage/skip.txt)

# Build one configuration with coverage of the RTL. The X options only take effect with
# +verilator+rand+reset+2, so one model serves plain and random-initial runs. Loops are
# unrolled only up to 8 passes, because the testbench's 64-byte loops, unrolled and nested
# through inlined functions, give C++ files of hundreds of megabytes. The C++ is compiled
# without optimization, which builds about six times faster than the default.
build_one() {
  local name=$1
  shift
  local dir="$out/$name"
  # Set REUSE_BUILD=1 to keep a model that is already built
  if [ "${REUSE_BUILD:-0}" = "1" ] && [ -x "$dir/obj/Vclb_tb" ]; then
    echo "coverage: reusing the $name model"
    rm -rf "$dir/cov" "$dir/log"
    mkdir -p "$dir/cov" "$dir/log"
    return 0
  fi
  rm -rf "$dir"
  mkdir -p "$dir/cov" "$dir/log"
  echo "coverage: building $name"
  if ! verilator --binary --timing --assert --coverage-line --coverage-user \
      --x-initial unique --x-assign unique --unroll-count 8 -j "$build_jobs" \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --top-module clb_tb --Mdir "$dir/obj" dv/coverage/clb_cov.vlt \
      -f rtl/clb.f -f dv/tb/clb_tb.f "$@" >"$dir/build.log" 2>&1; then
    echo "coverage: build of $name failed, see $dir/build.log"
    return 1
  fi
  echo "coverage: built $name"
}

# Build the configurations side by side, because most of a build runs on one thread
pids=()
for b in $builds; do
  case "$b" in
    large) build_one large "${large[@]}" & pids+=($!) ;;
    small) build_one small "${small[@]}" & pids+=($!) ;;
    *) echo "coverage: unknown build $b"; exit 1 ;;
  esac
done
status=0
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
if [ $status -ne 0 ]; then
  exit 1
fi

# Run one line of a list
run_one() {
  set -- $1
  local test=$1 build=$2 seed=$3
  local base=${build%%+*}
  local opts=(+verilator+seed+"$seed")
  case "$base" in
    large | small) ;;
    *) echo "RESULT $test $build $seed FAIL unknown build"; return ;;
  esac
  case " $builds " in
    *" $base "*) ;;
    *) echo "RESULT $test $build $seed NOTRUN build not selected"; return ;;
  esac
  case "$build" in
    *+randinit) opts+=(+verilator+rand+reset+2) ;;
  esac
  local reason
  reason=$(printf '%s\n' "$skips" | awk -v t="$test" '$1 == t {$1 = ""; sub(/^ +/, ""); print; exit}')
  if [ -n "$reason" ]; then
    echo "RESULT $test $build $seed SKIP $reason"
    return
  fi
  local tag="${test}_${build}_${seed}"
  local log="$out/$base/log/$tag.log"
  local start=$SECONDS
  timeout 1800 "$out/$base/obj/Vclb_tb" "+TEST=$test" "${opts[@]}" \
    +verilator+coverage+file+"$out/$base/cov/$tag.dat" >"$log" 2>&1
  local took=$((SECONDS - start))
  if grep -q "TEST $test PASS" "$log"; then
    echo "RESULT $test $build $seed PASS ${took}s"
  else
    echo "RESULT $test $build $seed FAIL ${took}s see $log"
  fi
}
export -f run_one
export out builds skips

results=$(printf '%s\n' "$runs" | while read -r line; do printf '%s\0' "$line"; done |
  xargs -0 -P "$jobs" -I{} bash -c 'line=$(run_one "$1"); echo "$line"; echo "$line" >&2' _ {})

# Judge against the expected outcome
while read -r test build seed expect reason; do
  got=$(echo "$results" | awk -v t="$test" -v b="$build" -v s="$seed" '$2==t && $3==b && $4==s {print $5}')
  if [ -z "$got" ]; then
    echo "MISSING $test $build $seed"
    status=1
  elif [ "$got" = "NOTRUN" ]; then
    echo "NOT RUN $test $build $seed, its build is not in BUILDS"
    status=1
  elif [ "$got" = "SKIP" ]; then
    echo "SKIPPED $test $build $seed, named in dv/coverage/skip.txt"
  elif [ "$expect" = "pass" ] && [ "$got" != "PASS" ]; then
    echo "FAILED $test $build $seed"
    status=1
  elif [ "$expect" = "known-fail" ] && [ "$got" = "PASS" ]; then
    echo "UNEXPECTED PASS $test $build $seed (listed as known failure: $reason)"
  elif [ "$expect" = "known-fail" ]; then
    echo "KNOWN FAILURE $test $build $seed: $reason"
  fi
done <<<"$runs"
total=$(echo "$results" | grep -c '^RESULT')
passed=$(echo "$results" | grep -c ' PASS ')
echo "coverage: tests run $total, passed $passed"

# Merge each build and write its line and branch records
infos=()
for b in $builds; do
  shopt -s nullglob
  dats=("$out/$b"/cov/*.dat)
  shopt -u nullglob
  if [ ${#dats[@]} -eq 0 ]; then
    echo "coverage: no coverage data for $b"
    status=1
    continue
  fi
  echo "coverage: merging ${#dats[@]} runs of $b"
  if ! verilator_coverage --write "$out/$b/merged.dat" "${dats[@]}" >"$out/$b/merge.log" 2>&1 ||
     ! verilator_coverage --write-info "$out/$b/merged.info" "$out/$b/merged.dat" >>"$out/$b/merge.log" 2>&1; then
    echo "coverage: verilator_coverage failed on $b, see $out/$b/merge.log"
    status=1
    continue
  fi
  infos+=("$b=$out/$b/merged.info")
done

# Judge the figures and the cover points
if ! python3 dv/coverage/gate.py --rtl rtl --points dv/coverage/cover_points.txt "${infos[@]/#/--info=}" \
     $(for b in $builds; do echo "--data=$b=$out/$b/merged.dat"; done); then
  status=1
fi

if [ $status -ne 0 ]; then
  echo "coverage: FAIL"
else
  echo "coverage: PASS"
fi
exit $status

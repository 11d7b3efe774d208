#!/usr/bin/env bash
# Line, branch and cover point coverage in Verilator
set -u
cd "$(dirname "$0")/../.."

# Print the runs that would be measured and stop, for make test to leave them out
list_only=0
if [ "${1:-}" = "--list" ]; then
  list_only=1
  shift
fi
out=${1:-build/coverage}
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-$(( (jobs + 1) / 2 ))}
builds=${BUILDS:-large small mmu_large mmu_small}

large=(-GDATA_W=256 -GNUM_RD=96 -GNUM_WR=64 -GNUM_REGIONS=32)
small=(-GDATA_W=128 -GNUM_RD=48 -GNUM_WR=32 -GNUM_REGIONS=16)
mmu_large=(-GDATA_W=256 -GID_W=8 -GNUM_TLB=64 -GNUM_WC=32 -GNUM_WALK=4 -GNUM_AR=16 -GNUM_AW=16 -GNUM_IDT=16 -GNUM_CTX=8)
mmu_small=(-GDATA_W=128 -GID_W=8 -GNUM_TLB=32 -GNUM_WC=16 -GNUM_WALK=2 -GNUM_AR=8 -GNUM_AW=8 -GNUM_IDT=8 -GNUM_CTX=8)

# Refuse to run without the tools and files
for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "coverage: missing tool $tool"
    exit 1
  fi
done
if [ ! -f dv/coverage/skip.txt ]; then
  echo "coverage: dv/coverage/skip.txt is missing"
  exit 1
fi
for b in $builds; do
  case "$b" in
    large | small | mmu_large | mmu_small) ;;
    *) echo "coverage: unknown build $b"; exit 1 ;;
  esac
done

# Collect test runs of every list
runs=$(cat dv/tests/cases/*.list | sed -e 's/#.*//' -e '/^[[:space:]]*$/d')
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
  runs=$(printf '%s\n' "$runs" | awk '$1 !~ /^(mmu_)?perf_/ && !seen[$1 " " $2]++')
  [ $list_only = 1 ] ||
    echo "coverage: $(printf '%s\n' "$runs" | wc -l) of $listed listed runs (first seed of each test and build, no perf_ or mmu_perf_ tests)"
fi

# Sort each run into measured (RUN), named in skip.txt (SKIP), of the home node (HOME), or of a
# build or test not selected (NOTRUN). The home node has no coverage build yet, so its runs are left
# to make test. TESTS, a regular expression on test names, selects tests while working on coverage.
sorted=$(printf '%s\n' "$runs" | awk -v builds=" $builds " -v tests="${TESTS:-}" '
  BEGIN {
    while ((getline line < "dv/coverage/skip.txt") > 0) {
      sub(/#.*/, "", line)
      if (split(line, field) > 0) skip[field[1]] = 1
    }
  }
  {
    base = $2
    sub(/\+.*/, "", base)
    if ($1 in skip) kind = "SKIP"
    else if (base ~ /^hn_/) kind = "HOME"
    else if (index(builds, " " base " ") == 0 || (tests != "" && $1 !~ tests)) kind = "NOTRUN"
    else kind = "RUN"
    print kind, $0
  }')
if [ $list_only = 1 ]; then
  printf '%s\n' "$sorted" | awk '$1 == "RUN" {print $2, $3, $4}'
  exit 0
fi
skips=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/coverage/skip.txt)
mkdir -p "$out"

# Build one configuration with coverage of the RTL. The X options only take effect with
# +verilator+rand+reset+2, so one model serves plain and random-initial runs. Loops are
# unrolled only up to 8 passes, because the testbench's 64-byte loops, unrolled and nested
# through inlined functions, give C++ files of hundreds of megabytes. The C++ is compiled
# without optimization, which builds about six times faster than the default.
build_one() {
  local name=$1 top control files
  case "$name" in
    large | small) top=clb_tb control=dv/coverage/clb_cov.vlt files=(-f rtl/clb.f -f dv/tb/clb_tb.f) ;;
    *) top=clb_mmu_tb control=dv/coverage/clb_mmu_cov.vlt files=(-f rtl/clb_mmu.f -f dv/mmu/clb_mmu_tb.f) ;;
  esac
  local -n params=$name
  local dir="$out/$name"

  # Set REUSE_BUILD=1 to keep a model that is already built
  if [ "${REUSE_BUILD:-0}" = "1" ] && [ -x "$dir/obj/V$top" ]; then
    echo "coverage: reusing the $name model"
    rm -rf "$dir/cov" "$dir/log"
    mkdir -p "$dir/cov" "$dir/log"
    return 0
  fi
  rm -rf "$dir"
  mkdir -p "$dir/cov" "$dir/log"
  echo "coverage: building $name"
  local start=$SECONDS
  if ! verilator --binary --timing --assert --coverage-line --coverage-user \
      --x-initial unique --x-assign unique --unroll-count 8 -j "$build_jobs" \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --top-module "$top" --Mdir "$dir/obj" "$control" \
      "${files[@]}" "${params[@]}" >"$dir/build.log" 2>&1; then
    echo "coverage: build of $name failed, see $dir/build.log"
    return 1
  fi
  times >"$dir/build.cpu"
  echo "coverage: built $name in $((SECONDS - start))s, $(cpu_seconds "$dir/build.cpu") CPU seconds"
}

# CPU seconds of a shell's children, from the output of times
cpu_seconds() {
  awk 'NR == 2 {split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] + 0.5}' "$1"
}

# Build the configurations side by side, as many at once as the jobs allow, because most of a
# build runs on one thread
status=0
running=0
slots=$(( jobs / build_jobs ))
[ "$slots" -ge 1 ] || slots=1
for b in $builds; do
  if [ "$running" -ge "$slots" ]; then
    wait -n || status=1
    running=$((running - 1))
  fi
  (build_one "$b") &
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  wait -n || status=1
  running=$((running - 1))
done
if [ $status -ne 0 ]; then
  echo "coverage: FAIL"
  exit 1
fi

# Run one line of a list. A run passes as it does in make test: the model exits with 0, and the
# log has the test's PASS line and no FAIL line.
run_one() {
  set -- $1
  local test=$1 build=$2 seed=$3
  local base=${build%%+*} binary
  local opts=(+verilator+seed+"$seed" +SEED="$seed")
  case "$base" in
    large | small) binary=Vclb_tb ;;
    mmu_large | mmu_small) binary=Vclb_mmu_tb ;;
    *) echo "RESULT $test $build $seed FAIL unknown build"; return ;;
  esac
  case "$build" in
    *+randinit) opts+=(+verilator+rand+reset+2) ;;
  esac
  if [ "$base" != "${base#mmu_}" ] && [ "$test" != "${test#mmu_chain}" ]; then
    echo "RESULT $test $build $seed FAIL the chain top has no coverage build"
    return
  fi
  local tag="${test}_${build}_${seed}"
  local log="$out/$base/log/$tag.log"
  local start=$SECONDS
  timeout 1800 "$out/$base/obj/$binary" "+TEST=$test" "${opts[@]}" \
    +verilator+coverage+file+"$out/$base/cov/$tag.dat" >"$log" 2>&1
  local rc=$?
  times >"$log.cpu"
  local cpu
  cpu=$(cpu_seconds "$log.cpu")
  if [ $rc -eq 0 ] && grep -q "TEST $test PASS" "$log" && ! grep -q "TEST $test FAIL" "$log"; then
    echo "RESULT $test $build $seed PASS ${cpu}s"
  else
    echo "RESULT $test $build $seed FAIL ${cpu}s exit $rc, see $log"
  fi
}
export -f run_one cpu_seconds
export out

results=$(printf '%s\n' "$sorted" | awk '$1 == "RUN" {$1 = ""; sub(/^ /, ""); print}' |
  while read -r line; do printf '%s\0' "$line"; done |
  xargs -0 -r -P "$jobs" -I{} bash -c 'line=$(run_one "$1"); echo "$line"; echo "$line" >&2' _ {})

# Judge against the expected outcome, as make test does
notrun=0
home=0
while read -r kind test build seed expect reason; do
  got=$(echo "$results" | awk -v t="$test" -v b="$build" -v s="$seed" '$2==t && $3==b && $4==s {print $5}')
  if [ "$kind" = "NOTRUN" ]; then
    notrun=$((notrun + 1))
    status=1
  elif [ "$kind" = "HOME" ]; then
    home=$((home + 1))
  elif [ "$kind" = "SKIP" ]; then
    echo "SKIPPED $test $build $seed, named in dv/coverage/skip.txt:" \
      "$(printf '%s\n' "$skips" | awk -v t="$test" '$1 == t {$1 = ""; sub(/^ +/, ""); print; exit}')"
  elif [ -z "$got" ]; then
    echo "MISSING $test $build $seed"
    status=1
  elif [ "$expect" = "pass" ] && [ "$got" != "PASS" ]; then
    echo "FAILED $test $build $seed"
    status=1
  elif [ "$expect" = "known-fail" ] && [ "$got" = "PASS" ]; then
    echo "UNEXPECTED PASS $test $build $seed (listed as known failure: $reason)"
  elif [ "$expect" = "known-fail" ]; then
    echo "KNOWN FAILURE $test $build $seed: $reason"
  elif [ "$expect" != "pass" ]; then
    echo "UNREADABLE $test $build $seed: expected outcome '$expect'"
    status=1
  fi
done <<<"$sorted"
if [ $home -gt 0 ]; then
  echo "LEFT $home home node runs to make test, which runs them in the simulator without coverage"
fi
if [ $notrun -gt 0 ]; then
  echo "NOT RUN $notrun runs, because their builds are not in BUILDS or their tests not in TESTS"
fi
total=$(echo "$results" | grep -c '^RESULT')
passed=$(echo "$results" | grep -c ' PASS [0-9]*s$')
echo "coverage: tests run $total, passed $passed"
for b in $builds; do
  echo "coverage: $b runs took $(echo "$results" | awk -v b="$b" '{base = $3; sub(/\+.*/, "", base)} base == b {sub(/s$/, "", $6); t += $6} END {print t + 0}') CPU seconds"
done

# Merge each build and write its line and branch records
for b in $builds; do
  shopt -s nullglob
  dats=("$out/$b"/cov/*.dat)
  shopt -u nullglob
  rm -f "$out/$b/merged.dat" "$out/$b/merged.info"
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
  fi
done

# Judge the figures and the cover points of each top over its own RTL files. The MMU's cover
# points name its builds large and small.
judge() {
  local scope=$1 files=$2 points=$3 prefix=$4
  local args=() b
  for b in $builds; do
    case "$b" in
      "$prefix"large | "$prefix"small)
        args+=("--info=${b#"$prefix"}=$out/$b/merged.info" "--data=${b#"$prefix"}=$out/$b/merged.dat") ;;
    esac
  done
  [ ${#args[@]} -gt 0 ] || return 0
  python3 dv/coverage/gate.py --scope "$scope" --files "$files" --points "$points" "${args[@]}"
}
judge bridge rtl/clb.f dv/coverage/cover_points.txt "" || status=1
judge MMU rtl/clb_mmu.f dv/coverage/mmu_cover_points.txt mmu_ || status=1

if [ $status -ne 0 ]; then
  echo "coverage: FAIL"
else
  echo "coverage: PASS"
fi
exit $status

#!/usr/bin/env bash
# Mutant runs
#
# Usage: dv/mutants/run.sh [OUT_DIR]   (JOBS and MUT_TIMEOUT in seconds may be set, and MUT_UNITS
# names the units whose rows run, all when unset)
# Each row of mutants.tsv is applied to its own copy of the RTL under OUT_DIR and its test is run
# there. A build failure, a wall-clock timeout or a test that fails without the fault gives no
# verdict and never counts as a kill.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-build/mutants}" && cd "${1:-build/mutants}" && pwd)
jobs=${JOBS:-$(nproc)}
limit=${MUT_TIMEOUT:-600}
table=$root/${MUT_TABLE:-dv/mutants/mutants.tsv}
waivers=$root/${MUT_WAIVERS:-dv/mutants/waivers.tsv}
sim_run=$root/tools/sim_run.sh
sim_mmu_run=$root/tools/sim_mmu_run.sh
sim_hn_run=$root/tools/sim_hn_run.sh
sim_unit=$root/tools/sim_unit.sh
start=$(date +%s)

large=(-GDATA_W=256 -GNUM_RD=96 -GNUM_WR=64 -GNUM_REGIONS=32)
small=(-GDATA_W=128 -GNUM_RD=48 -GNUM_WR=32 -GNUM_REGIONS=16)
mmu_large=(-GDATA_W=256 -GID_W=8 -GNUM_TLB=64 -GNUM_WC=32 -GNUM_WALK=4 -GNUM_AR=16 -GNUM_AW=16 -GNUM_IDT=16 -GNUM_CTX=8)
mmu_small=(-GDATA_W=128 -GID_W=8 -GNUM_TLB=32 -GNUM_WC=16 -GNUM_WALK=2 -GNUM_AR=8 -GNUM_AW=8 -GNUM_IDT=8 -GNUM_CTX=8)
hn_large=(-GDATA_W=256 -GNUM_IO=2 -GNUM_CPU=4 -GNUM_HT=128 -GNUM_EVT=8 -GSF_SETS=2048 -GSF_WAYS=8)
hn_small=(-GDATA_W=128 -GNUM_IO=1 -GNUM_CPU=2 -GNUM_HT=64 -GNUM_EVT=4 -GSF_SETS=2048 -GSF_WAYS=4)

# Apply one fault: FILE LINE OLD NEW; prints the line it changed, or nothing
apply_fault() {
  OLD=$3 NEW=$4 awk -v want="$2" '
    { text[NR] = $0; if (index($0, ENVIRON["OLD"]) > 0) hits[++n] = NR }
    END {
      pick = 0
      if (index(text[want], ENVIRON["OLD"]) > 0) pick = want
      else if (n == 1) pick = hits[1]
      if (pick == 0) exit 1
      s = text[pick]; i = index(s, ENVIRON["OLD"])
      text[pick] = substr(s, 1, i - 1) ENVIRON["NEW"] substr(s, i + length(ENVIRON["OLD"]))
      for (k = 1; k <= NR; k++) print text[k] > FILENAME ".mut"
      print pick
    }' "$1" && mv "$1.mut" "$1"
}

# Run one row and print RESULT ID VERDICT TEST DETAIL
run_row() {
  local id=$1 file=$3 line=$4 test=$7 old=$8 new=$9
  local name build seed dir log rc at
  read -r name build seed <<< "$test"
  dir=$out/$id
  log=$out/$id.log
  rm -rf "$dir" "$log"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/include" "$dir/"

  # Plant the fault in the copy, except for a baseline row
  at=-
  if [ "$old" != "-" ] && ! at=$(apply_fault "$dir/rtl/$file" "$line" "$old" "$new"); then
    echo "RESULT $id line-gone $test: $file:$line"
    return
  fi

  # Run the row's test in the copy
  local params=()
  case "$build" in
    large) params=("${large[@]}") ;;
    small) params=("${small[@]}") ;;
    mmu_large) params=("${mmu_large[@]}") ;;
    mmu_small) params=("${mmu_small[@]}") ;;
    hn_large) params=("${hn_large[@]}") ;;
    hn_small) params=("${hn_small[@]}") ;;
    *) echo "RESULT $id no-verdict $test: unknown build $build"; return ;;
  esac
  cd "$dir" || return
  if [ "$name" = "clb_wr_trk_tb" ]; then
    local defines=()
    [ "$build" = "small" ] && defines=(-DCLB_SMALL)
    timeout "$limit" "$sim_unit" "$log" dv/unit/clb_wr_trk_tb.f clb_wr_trk_tb "$seed" "${defines[@]}"
    rc=$?
    started='^\[[0-9]+\] phase '
    passed="^PASS clb_wr_trk_tb"
  elif [ "$name" = "clb_hn_dbuf_tb" ]; then
    local defines=()
    [ "$build" = "hn_small" ] && defines=(-DCLB_SMALL)
    timeout "$limit" "$sim_unit" "$log" dv/unit/clb_hn_dbuf_tb.f clb_hn_dbuf_tb "$seed" "${defines[@]}"
    rc=$?
    started='^\[[0-9]+\] phase '
    passed="^PASS clb_hn_dbuf_tb"
  elif [[ "$build" == hn_* ]]; then
    timeout "$limit" "$sim_hn_run" "$log" clb_hn_tb "$name" "$seed" 0 rtl/clb_hn.f:dv/hn/clb_hn_tb.f "${params[@]}"
    rc=$?
    started="^TEST $name starting"
    passed="^TEST $name PASS"
  elif [[ "$build" == mmu_* ]]; then
    timeout "$limit" "$sim_mmu_run" "$log" clb_mmu_tb "$name" "$seed" 0 rtl/clb_mmu.f:dv/mmu/clb_mmu_tb.f \
      "${params[@]}"
    rc=$?
    started="^TEST $name starting"
    passed="^TEST $name PASS"
  else
    timeout "$limit" "$sim_run" "$log" "$name" "$seed" 0 "${params[@]}"
    rc=$?
    started="^TEST $name starting"
    passed="^TEST $name PASS"
  fi

  # Classify from the exit code and the log
  local verdict detail
  if [ $rc -eq 124 ]; then
    verdict=no-verdict detail="wall-clock timeout after ${limit}s"
  elif ! grep -Eq "$started" "$log"; then
    verdict=no-verdict detail="does not build: $(grep -m1 -i error "$log")"
  elif grep -q "FAIL (unknown test)" "$log"; then
    verdict=no-verdict detail="the testbench has no test $name"
  elif [ $rc -eq 0 ] && grep -Eq "$passed" "$log"; then
    verdict=survived detail="test passes"
  else
    verdict=killed
    if grep -q "watchdog" "$log"; then
      detail="watchdog"
    elif grep -Eqi "assert" "$log"; then
      detail="assertion: $(grep -m1 -Ei 'assert' "$log" | cut -c1-100)"
    else
      detail="$(grep -m1 -E 'FAIL|ERROR|FATAL' "$log" | cut -c1-100)"
      [ -z "$detail" ] && detail="exit $rc"
    fi
  fi
  echo "RESULT $id $verdict $test: $file:$at, $detail"
}
export -f run_row apply_fault
export root out limit sim_run sim_mmu_run sim_hn_run sim_unit
export large_s="${large[*]}" small_s="${small[*]}" mmu_large_s="${mmu_large[*]}" mmu_small_s="${mmu_small[*]}"
export hn_large_s="${hn_large[*]}" hn_small_s="${hn_small[*]}"

# Run rows in parallel
run_rows() {
  while IFS= read -r row; do printf '%s\0' "$row"; done |
    xargs -0 -P "$jobs" -I{} bash -c 'large=($large_s); small=($small_s); mmu_large=($mmu_large_s); mmu_small=($mmu_small_s); hn_large=($hn_large_s); hn_small=($hn_small_s); IFS=$'"'\t'"' read -r -a f <<< "$1"; run_row "${f[@]}"' _ {}
}

# Rows of the units that have joined
rows_of_units() {
  grep -v '^#' "$table" | awk -F'\t' -v units="${MUT_UNITS:-}" '
    BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep[list[i]] = 1 }
    n == 0 || ($2 in keep)'
}

# Check that every test passes without a fault
echo "mutants: $(rows_of_units | wc -l) of $(grep -vc '^#' "$table") rows, $jobs jobs, timeout ${limit}s, output $out"
tests=$(rows_of_units | cut -f7 | sort -u)
base=$(echo "$tests" | awk '{ printf "base%d\t-\t-\t-\t-\t-\t%s\t-\t-\n", NR, $0 }' | run_rows)
echo "$base" | awk '{ print "baseline", $4, $5, $6, ($3 == "survived") ? "passes" : "FAILS " $3 }' | sed 's/: / /'
broken=$(echo "$base" | awk '$3 != "survived" { print $4, $5, $6 }' | sed 's/:$//')

# Run the mutants
results=$(rows_of_units | run_rows)
while read -r test; do
  [ -z "$test" ] && continue
  results=$(echo "$results" | awk -v t="$test" '
    $3 != "line-gone" && ($4 " " $5 " " $6) == t ":" { $3 = "no-verdict"; $0 = $0 ", the test fails without the fault" }
    { print }')
done <<< "$broken"
echo "$results" | sort -k2,2 | sed 's/^RESULT //'

# Read the waivers
declare -A waived=()
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in '#'* | '') continue ;; esac
    if [ -z "$reason" ]; then
      echo "waiver for $id gives no reason"
      exit 1
    fi
    waived[$id]=$reason
  done < "$waivers"
fi
if [ ${#waived[@]} -gt 2 ]; then
  echo "more than two waivers in $waivers"
  exit 1
fi

# Summarize and judge
status=0
count() { echo "$results" | grep -c "^RESULT [^ ]* $1 "; }
echo "killed $(count killed), survived $(count survived), no verdict $(count no-verdict), line gone $(count line-gone)"
while read -r _ id verdict rest; do
  case "$verdict" in
    survived)
      if [ -n "${waived[$id]:-}" ]; then
        echo "WAIVED $id: ${waived[$id]}"
      else
        echo "SURVIVED $id"
        status=1
      fi
      ;;
    no-verdict)
      echo "NO VERDICT $id"
      status=1
      ;;
    line-gone)
      echo "LINE GONE $id"
      status=1
      ;;
  esac
done <<< "$results"
echo "mutants: done in $(($(date +%s) - start))s"
exit $status

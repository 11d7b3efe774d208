#!/usr/bin/env bash
# Run one home node testbench test in the simulator: LOG TOP TEST SEED RANDINIT FILELISTS PARAMS...
# FILELISTS is a colon-separated list of .f files.
set -u
log=$1
top=$2
test=$3
seed=$4
randinit=$5
lists=$6
shift 6

opts=()
IFS=: read -r -a files <<<"$lists"
for f in "${files[@]}"; do
  opts+=(-f "$f")
done
if [ "$randinit" = "1" ]; then
  opts+=(--two-state=random:"$seed" --two-state-module clb_hn_top)
fi

# One thread to build and one to simulate: the regression runs tests side by side, and the simulator's own
# threads cost about half as much CPU again on this design as they save in time
opts+=(--threads 1 --build-threads 1)

poppy sim "${opts[@]}" --top "$top" "$@" "+TEST=$test" "+SEED=$seed" --seed "$seed" >"$log" 2>&1
rc=$?

# A failed assertion ends the run with a nonzero exit after the testbench has printed its verdict
if [ "$rc" -ne 0 ] && grep -q "^TEST $test PASS" "$log"; then
  echo "TEST $test FAIL (simulator exit $rc, see the assertion messages above)" >>"$log"
fi
exit "$rc"

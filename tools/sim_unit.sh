#!/usr/bin/env bash
# Run one unit testbench in the simulator: LOG FILELIST TOP SEED [DEFINES...]
set -u
log=$1
list=$2
top=$3
seed=$4
shift 4

poppy sim -f "$list" --top "$top" --seed "$seed" "$@" >"$log" 2>&1

#!/usr/bin/env bash
# Run one testbench test in the simulator
set -u
log=$1
test=$2
seed=$3
randinit=$4
shift 4

opts=()
if [ "$randinit" = "1" ]; then
  opts+=(--two-state=random:"$seed" --two-state-module clb_top)
fi

poppy sim -f rtl/clb.f -f dv/tb/clb_tb.f --top clb_tb "$@" "+TEST=$test" --seed "$seed" "${opts[@]}" >"$log" 2>&1

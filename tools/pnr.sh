#!/usr/bin/env bash
# Synthesis and layout of the reduced build: tools/pnr.sh OUT_DIR
set -eu
root=$(pwd)
out=$(realpath -m "${1:?usage: tools/pnr.sh OUT_DIR}")
size=${CLB_SIZE:-reduced}
cores=${PNR_CORES:-4}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
config=$root/syn/config.mk
flow=(make -f "$flow_home/Makefile" DESIGN_CONFIG="$config" CLB_SIZE="$size" WORK_HOME="$out/flow")

# Start from an empty folder, as every stage is redone
rm -rf "$out"
mkdir -p "$out/flow"

# Take the parameters from the layout config
params=$("${flow[@]}" -s print-VERILOG_TOP_PARAMS | sed -n 's/^VERILOG_TOP_PARAMS: //p')
if [ -z "$params" ]; then
  echo "pnr: the config gives no parameters for size $size"
  exit 1
fi
overrides=$(echo "$params" | awk '{ for (i = 1; i < NF; i += 2) printf "-G%s=%s ", $i, $(i + 1) }')
echo "$overrides" > "$out/params.txt"
echo "pnr: size $size, $overrides"

# Synthesize, keeping the stages for the equivalence check
echo "pnr: synthesis"
start=$SECONDS
FLOW_HOME=$flow_home gatesyn tools/synth.tcl out="$out/synth" stages="$out/synth/stages" \
  sdc=syn/constraints.sdc files=rtl/clb.f threads="$cores" $overrides > "$out/synth.log" 2>&1 || {
  echo "pnr: synthesis failed, see $out/synth.log"
  exit 1
}
grep '^synth: ' "$out/synth.log" | tail -n 15
echo "pnr: synthesis took $((SECONDS - start)) s"

# Lay out with the stock flow scripts
echo "pnr: layout on $cores cores, log in $out/flow.log"
start=$SECONDS
(cd "$out/flow" && "${flow[@]}" OPENROAD_EXE="$(command -v laypnr)" \
  SYNTH_NETLIST_FILES="$out/synth/clb_top.v" NUM_CORES="$cores") > "$out/flow.log" 2>&1 || {
  echo "pnr: layout failed, see $out/flow.log"
  tail -n 20 "$out/flow.log"
  exit 1
}
echo "pnr: layout took $((SECONDS - start)) s"

# Print and judge the figures
python3 syn/pnr_report.py "$out/flow/reports/asap7/clb/base" "$out/flow/logs/asap7/clb/base"

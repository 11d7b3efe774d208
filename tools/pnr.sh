#!/usr/bin/env bash
# Synthesis and layout of one top at the reduced build: tools/pnr.sh OUT_DIR
set -eu
root=$(pwd)
out=$(realpath -m "${1:?usage: tools/pnr.sh OUT_DIR}")
top=${CLB_TOP:-clb_top}
size=${CLB_SIZE:-reduced}
cores=${PNR_CORES:-4}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
config=$root/syn/config.mk
flow=(make -f "$flow_home/Makefile" DESIGN_CONFIG="$config" CLB_TOP="$top" CLB_SIZE="$size" WORK_HOME="$out/flow")

# Start from an empty folder, as every stage is redone
rm -rf "$out"
mkdir -p "$out/flow"

# Take the file list, the parameters and the nickname from the layout config
case $top in
  clb_top) files=rtl/clb.f; macros=1 ;;
  clb_mmu_top) files=rtl/clb_mmu.f; macros=0 ;;
  *) echo "pnr: unknown top $top"; exit 2 ;;
esac
params=$("${flow[@]}" -s print-VERILOG_TOP_PARAMS | sed -n 's/^VERILOG_TOP_PARAMS: //p')
if [ -z "$params" ]; then
  echo "pnr: the config gives no parameters for $top at size $size"
  exit 1
fi
nickname=$("${flow[@]}" -s print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME: //p')
if [ -z "$nickname" ]; then
  echo "pnr: the config gives no nickname for $top"
  exit 1
fi
overrides=$(echo "$params" | awk '{ for (i = 1; i < NF; i += 2) printf "-G%s=%s ", $i, $(i + 1) }')
echo "$overrides" > "$out/params.txt"
echo "$top $files $nickname" > "$out/top.txt"
echo "pnr: $top, size $size, $overrides"

# Synthesize, keeping the stages for the equivalence check
echo "pnr: synthesis"
start=$SECONDS
FLOW_HOME=$flow_home gatesyn tools/synth.tcl out="$out/synth" stages="$out/synth/stages" \
  top="$top" sdc=syn/constraints.sdc files="$files" threads="$cores" $overrides > "$out/synth.log" 2>&1 || {
  echo "pnr: synthesis failed, see $out/synth.log"
  exit 1
}
grep '^synth: ' "$out/synth.log" | tail -n 15
echo "pnr: synthesis took $((SECONDS - start)) s"

# Lay out with the stock flow scripts
echo "pnr: layout on $cores cores, log in $out/flow.log"
start=$SECONDS
(cd "$out/flow" && "${flow[@]}" OPENROAD_EXE="$(command -v laypnr)" \
  SYNTH_NETLIST_FILES="$out/synth/$top.v" NUM_CORES="$cores") > "$out/flow.log" 2>&1 || {
  echo "pnr: layout failed, see $out/flow.log"
  tail -n 20 "$out/flow.log"
  exit 1
}
echo "pnr: layout took $((SECONDS - start)) s"

# Print and judge the figures
python3 syn/pnr_report.py "$out/flow/reports/asap7/$nickname/base" "$out/flow/logs/asap7/$nickname/base" \
  "$top" "$macros"

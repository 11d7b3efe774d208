#!/usr/bin/env bash
# Equivalence of the routed netlist and the RTL: tools/eq.sh PNR_DIR
set -eu
pnr=$(realpath "${1:?usage: tools/eq.sh PNR_DIR}")
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM
threads=${EQ_THREADS:-4}
if [ ! -f "$pnr/top.txt" ]; then
  echo "eq: $pnr/top.txt is missing, run the layout first"
  exit 1
fi
read -r top files nickname < "$pnr/top.txt"
netlist=$pnr/flow/results/asap7/$nickname/base/6_final.v
for input in "$netlist" "$pnr/params.txt" "$pnr/synth/stages"; do
  if [ ! -e "$input" ]; then
    echo "eq: $input is missing, run the layout first"
    exit 1
  fi
done
overrides=$(cat "$pnr/params.txt")
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
box_words=()
if [ "$top" = clb_top ]; then
  libs+=("$lib_dir/fakeram7_64x256.lib")
  box_words+=(--blackbox fakeram7_64x256)
fi

# Gather the inputs one folder below the working folder, as real files
work=$pnr/eq
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$pnr/synth/stages" "$work/in/stages"

# Write the RTL as a reference at the same parameters, with the macros as boxes
echo "eq: writing the reference of $top, $overrides"
lib_words=()
for lib in "${libs[@]}"; do
  lib_words+=(--lib "$lib")
done
g_words=()
for word in $overrides; do
  g_words+=(-G "${word#-G}")
done
gatesyn ref --top "$top" "${lib_words[@]}" "${box_words[@]}" "${g_words[@]}" \
  --findings "$work/in/ref.found" -o "$work/in/ref.v" -f "$files" > "$work/ref.log" 2>&1 || {
  echo "eq: the reference was not written, see $work/ref.log"
  exit 1
}
# Show the findings that bear on the proof, leaving out the names in use
grep -v -E '^(wire|memory|module|file|box) ' "$work/in/ref.found" | sed 's/^/eq: finding: /' || true

# Prove with golden_x free, so the netlist must agree whatever an x of the reference holds. An x, an
# undriven net or a case pragma in the findings can then only fail the proof, never pass it wrongly.
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  echo "eq: the findings name an x, an undriven net or a case pragma, which the strict proof may not close"
fi
echo "eq: golden_x free"

# Write the job
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: $threads
budget_wall_s: 3600
JOB

# Prove, passing on exit 0 alone
echo "eq: proving the routed netlist against the reference"
start=$SECONDS
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1 || status=$?
tail -n 15 "$work/run.log"
echo "eq: eqcheck exit $status after $((SECONDS - start)) s"
case $status in
  0) echo "eq: PASS" ;;
  1) echo "eq: FAIL, not equivalent" ;;
  2) echo "eq: FAIL, no answer" ;;
  *) echo "eq: FAIL, the check could not run" ;;
esac
exit $status

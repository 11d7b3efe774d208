#!/usr/bin/env bash
# Gate-level simulation of a netlist: tools/gls.sh PNR_DIR synth|routed TEST SEED [selftest]
set -eu
pnr=$(realpath "${1:?usage: tools/gls.sh PNR_DIR synth|routed TEST SEED}")
stage=${2:?}
test=${3:?}
seed=${4:?}
mode=${5:-test}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cell_dir=$flow_home/platforms/asap7/verilog/stdcell
if [ ! -f "$pnr/top.txt" ]; then
  echo "gls: $pnr/top.txt is missing, run the layout first"
  exit 1
fi
read -r top files nickname < "$pnr/top.txt"
case $top in
  clb_top) bench=clb_tb; bench_files=dv/tb/clb_tb.f; models=dv/gls/fakeram7_64x256.sv; bind=dv/gls/clb_x_bind.sv ;;
  clb_mmu_top) bench=clb_mmu_tb; bench_files=dv/mmu/clb_mmu_tb.f; models=; bind=dv/gls/clb_mmu_x_bind.sv ;;
  *) echo "gls: unknown top $top"; exit 2 ;;
esac
case $stage in
  synth) netlist=$pnr/synth/$top.v ;;
  routed) netlist=$pnr/flow/results/asap7/$nickname/base/6_final.v ;;
  *) echo "gls: unknown netlist $stage"; exit 2 ;;
esac
for input in "$netlist" "$pnr/params.txt"; do
  if [ ! -f "$input" ]; then
    echo "gls: $input is missing, run the layout first"
    exit 1
  fi
done
overrides=$(cat "$pnr/params.txt")
work=$pnr/gls/$stage
mkdir -p "$work"

# Give the netlist's top the parameters it was built with, so that the testbench can name them
{
  awk -v params="$overrides" -v top="$top" '
    BEGIN { n = split(params, words, " ") }
    { print }
    !done && $0 ~ ("^module " top "[[:space:]]*\\(") { in_header = 1 }
    in_header && /\);[[:space:]]*$/ {
      in_header = 0; done = 1
      for (i = 1; i <= n; i++) {
        split(substr(words[i], 3), pair, "=")
        printf "  parameter int %s = %s;\n", pair[1], pair[2]
        checks = checks sprintf("%s%s == %s", (i > 1 ? " && " : ""), pair[1], pair[2])
      }
      printf "  initial if (!(%s)) $fatal(1, \"netlist built for %s\");\n", checks, params
    }
  ' "$netlist"
} > "$work/$top.v"
if ! grep -q '^  parameter int DATA_W' "$work/$top.v"; then
  echo "gls: could not find the header of $top in $netlist"
  exit 1
fi

# List the packages, cell models, macro model, netlist and checker
cat > "$work/files.f" <<LIST
+define+CLB_NETLIST
$(grep -v -E '^[[:space:]]*(//|#)' "$files" | grep -E '_pkg\.sv[[:space:]]*$')
$(ls "$cell_dir"/asap7sc7p5t_*_RVT_*.v)
$cell_dir/empty.v
$models
$work/$top.v
dv/gls/clb_x_check.sv
$bind
LIST

# Arm the output check from time zero in a self-test, which must then fail
plusargs=()
log=$work/${test}_${seed}.log
if [ "$mode" = selftest ]; then
  plusargs+=(+XCHECK_FROM_START)
  log=$work/${test}_${seed}_selftest.log
fi

# Run from unknown values, in four states, without cell delays
echo "gls: $test on the $stage netlist of $top, seed $seed, $overrides${plusargs[*]:+ ${plusargs[*]}}"
start=$SECONDS
status=0
poppy sim -f "$work/files.f" -f "$bench_files" --top "$bench" $overrides -nospecify \
  "+TEST=$test" "+SEED=$seed" --seed "$seed" "${plusargs[@]}" > "$log" 2>&1 || status=$?
grep -i -E '^(TEST|x check)|error' "$log" | grep -v '^Time' | head -n 20 || true
echo "gls: exit $status after $((SECONDS - start)) s, log in $log"

if [ "$mode" = selftest ]; then
  if [ "$status" -ne 0 ] && grep -q "^ERROR: .*x check: control outputs unknown" "$log"; then
    echo "gls: PASS, the output check caught the unknown outputs before reset"
    exit 0
  fi
  echo "gls: FAIL, the output check did not fire before reset"
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q "^TEST $test PASS" "$log" || ! grep -q "^x check: [1-9][0-9]* cycles checked" "$log"; then
  echo "gls: FAIL $test on the $stage netlist"
  exit 1
fi
echo "gls: PASS $test on the $stage netlist"

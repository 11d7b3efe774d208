#!/usr/bin/env bash
# Prove a surviving mutant equivalent to its module
#
# Usage: dv/mutants/equiv.sh TABLE ID [OUT_DIR]
# The row's fault is planted in a copy of its file, the module is renamed, and Yosys proves every
# output and register of the copy equal to the original's. Only the mutated net itself may differ.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/$1
id=$2
out=$(mkdir -p "${3:-build/equiv}/$id" && cd "${3:-build/equiv}/$id" && pwd)

# Read the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "equiv: no row $id in $table"
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ _ _ old new <<<"$row"
module=$(sed -n 's/^module \([a-z_0-9]*\).*/\1/p' "$root/rtl/$file" | head -1)

# Plant the fault in a renamed copy
cp "$root/rtl/$file" "$out/gold.sv"
OLD=$old NEW=$new awk -v want="$line" '
  NR == want && index($0, ENVIRON["OLD"]) > 0 {
    i = index($0, ENVIRON["OLD"])
    $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"]))
    found = 1
  }
  { print }
  END { if (!found) exit 1 }' "$out/gold.sv" | sed "s/^module $module/module ${module}_mut/" >"$out/gate.sv" || {
  echo "equiv: line $line of $file does not hold the row's text"
  exit 1
}
packages=$(grep -l '^package' "$root"/rtl/*_pkg.sv | tr '\n' ' ')

# Read the units that the module instantiates from the other RTL files
others=$(grep -L '^package' "$root"/rtl/*.sv | grep -v "/$file\$" | tr '\n' ' ')

# Prove the copy equal to the original
cat >"$out/equiv.ys" <<SCRIPT
read_slang -D SYNTHESIS $packages $others $out/gold.sv $out/gate.sv --top $module --top ${module}_mut
proc
opt_clean
rename $module gold
rename ${module}_mut gate
equiv_make gold gate equiv
hierarchy -top equiv
flatten
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status
SCRIPT
echo "equiv: $id, $module in $file line $line"
yosys -q -l "$out/equiv.log" "$out/equiv.ys" >/dev/null 2>&1
mutated=$(grep -c 'Unproven \$equiv' "$out/equiv.log")
if ! grep -q "Found a total of\|Found [0-9]* \$equiv cells" "$out/equiv.log"; then
  echo "equiv: $id gave no answer, see $out/equiv.log"
  exit 1
fi
grep 'Unproven \$equiv' "$out/equiv.log" | sed 's/^ */equiv: unproven /'
echo "equiv: $mutated unproven, see $out/equiv.log"

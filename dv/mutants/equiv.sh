#!/usr/bin/env bash
# Mutant equivalence
set -euo pipefail
cd "$(dirname "$0")/../.."

id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "$id: not in the table"; exit 1; }
file=$(cut -f3 <<< "$row")
line=$(cut -f4 <<< "$row")
old=$(cut -f7 <<< "$row")
new=$(cut -f8 <<< "$row")
module=$(basename "$file" .sv)
work=${MUTANT_WORK:-build/mutants}/equiv/$id
rm -rf "$work"
mkdir -p "$work/tree"

# Apply the fault to a copy of the tree
cp -r rtl syn tools "$work/tree"/
python3 dv/mutants/apply.py "$file" "$work/tree/$file" "$old" "$new" "$line"
list=rtl/cur_sls_infer.f
grep -qx "$file" "$list" || list=rtl/cur_sls_train.f

# Prove the mutant's synthesized netlist equal to the original RTL
echo "$id: proving $module with the mutant of $file:$line against the original"
if ! bash tools/mutant_equiv.sh "$module" "$list" . "$work/tree" "$work/netlist"; then
  echo "$id: NOT proved equivalent by the equivalence checker (log $work/netlist/proof.log)"
  exit 1
fi

# Prove it again with Yosys's equivalence passes, on the original and the mutant as two modules
cp "$work/tree/$file" "$work/gate.sv"
sed "0,/module $module/s//module gold_unit/" "$file" > "$work/gold.sv"
sed -i "0,/module $module/s//module gate_unit/" "$work/gate.sv"
rm -rf "$work/tree"

# Read the package, common cells, arithmetic and the unit's other modules
deps="rtl/cur_pkg.sv rtl/idx/cur_idx_pkg.sv rtl/update/cur_update_pkg.sv $(echo rtl/common/*.sv rtl/arith/*.sv)"
for other in "$(dirname "$file")"/*.sv; do
  case $other in "$file" | */cur_idx_pkg.sv | */cur_update_pkg.sv) ;; *) deps="$deps $other" ;; esac
done
prepare() {
  echo "read_slang -D SYNTHESIS --top $1_unit $deps $work/$1.sv"
  echo "hierarchy -top $1_unit"
  printf 'proc\nflatten\nmemory\nasync2sync\nopt_clean\n'
  echo "rename $1_unit $1"
  echo "design -stash $1"
}
{
  prepare gold
  prepare gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  printf 'equiv_make gold gate equiv\nhierarchy -top equiv\nequiv_simple -seq 2\nequiv_induct\nequiv_status -assert\n'
} > "$work/equiv.ys"

# Take identical netlists after elaboration and optimization as a proof on their own
for side in gold gate; do
  timeout 600 yosys -q -p "read_slang -D SYNTHESIS --top ${side}_unit $deps $work/$side.sv; \
    hierarchy -top ${side}_unit; proc; flatten; opt -full; rename ${side}_unit unit; \
    write_verilog -noattr $work/$side.net.v" > "$work/$side.net.log" 2>&1 || true
done
if [ -s "$work/gold.net.v" ] && cmp -s "$work/gold.net.v" "$work/gate.net.v"; then
  echo "$id: equivalent (equivalence checker, and identical Yosys netlists)"
  exit 0
fi

if timeout 600 yosys -q -s "$work/equiv.ys" > "$work/equiv.log" 2>&1; then
  echo "$id: equivalent (equivalence checker and Yosys)"
else
  echo "$id: NOT proved equivalent by Yosys, though the equivalence checker proved it (log $work/equiv.log)"
  exit 1
fi

#!/usr/bin/env bash
# Mutant equivalence proof
set -u

if [ $# -ne 5 ]; then
  echo "usage: $0 MODULE FILE_LIST ORIGINAL_TREE MUTANT_TREE OUT_DIR" >&2
  exit 2
fi
module=$1
list=$2
original=$(cd "$3" && pwd -P)
mutant=$(cd "$4" && pwd -P)
mkdir -p "$5"
out=$(cd "$5" && pwd -P)
budget=${MUTANT_EQ_BUDGET:-600}
threads=${MUTANT_EQ_THREADS:-1}

# Take the libraries of the sign-off proof
{ read -r lib_dir; read -r macros; read -r libraries; } < <(make -s -C "$original" --no-print-directory print-eq-libs)
if [ -z "$libraries" ]; then
  echo "equivalence: no libraries from the sign-off settings"
  exit 3
fi

# Keep the inputs one folder below the real working folder, since eqcheck takes no link and
# nothing in its own folder
check=$out/check
rm -rf "$check" "$out/syn"
mkdir -p "$check/in"

# Write the reference of the original RTL with the macros as boxes
echo "equivalence: reference of $module from the original RTL"
macro_libs=()
for macro in $macros; do
  macro_libs+=(--lib "$lib_dir/$macro.lib")
done
if ! (cd "$original" && gatesyn ref --top "$module" -D CUR_MACROS --threads "$threads" "${macro_libs[@]}" \
  --findings "$check/in/ref.v.findings" -o "$check/in/ref.v" -f "$list") > "$out/ref.log" 2>&1; then
  tail -n 20 "$out/ref.log"
  echo "equivalence: no reference of $module"
  exit 3
fi

# Synthesize the mutant with its inner stages as hints
echo "equivalence: synthesis of the mutated $module"
if ! (cd "$mutant" && SYNTH_STAGES="$check/in/stages" SYNTH_THREADS="$threads" \
  gatesyn tools/synth.tcl "$module" "$list" "$out/syn") > "$out/synth.log" 2>&1; then
  tail -n 20 "$out/synth.log"
  echo "equivalence: synthesis of the mutant failed"
  exit 3
fi
cp "$out/syn/$module.v" "$check/in/net.v"

# Fill in the sign-off job, without the clock or reset where the unit has none
libs=$(for lib in $libraries; do printf "'%s/%s', " "$lib_dir" "$lib"; done)
sed -e "s|{top}|$module|g" -e "s|{libs}|${libs%, }|" -e "s|{threads}|$threads|" \
  -e "s|{budget}|$budget|" -e "/^budget_rss_gb:/d" "$original/tools/eq_job.yaml" > "$check/job.yaml"
ports=$(sed -n "/^module $module(/,/);/p" "$check/in/ref.v")
grep -qw clk_i <<< "$ports" || sed -i "/^clock:/d" "$check/job.yaml"
grep -qw rst_ni <<< "$ports" || sed -i "/^reset/d" "$check/job.yaml"

# Prove the mutant's netlist equal to the original; only exit 0 passes
echo "equivalence: proving, up to $budget s"
(cd "$check" && eqcheck --config job.yaml) > "$out/proof.log" 2>&1
status=$?
grep -E 'Verdict:' "$out/proof.log" | tail -n 1
rm -rf "$check/in/stages" "$out/syn"
exit "$status"

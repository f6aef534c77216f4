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
lib_dir=${PLATFORM_DIR:-$FLOW_HOME/platforms/asap7}/lib/NLDM
macros="fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64"
cells="asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"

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

# Write the job with every library of synthesis
libs=""
for lib in $cells; do
  libs="$libs'$lib_dir/$lib', "
done
for macro in $macros; do
  libs="$libs'$lib_dir/$macro.lib', "
done
cat > "$check/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
JOB

# Name the clock and the reset where the unit has them, and hold the reset over the two-stage
# synchronizer
ports=$(sed -n "/^module $module(/,/);/p" "$check/in/ref.v")
if grep -qw clk_i <<< "$ports"; then
  echo "clock: ['clk_i']" >> "$check/job.yaml"
fi
if grep -qw rst_ni <<< "$ports"; then
  printf 'reset: {rst_ni: 0}\nreset_cycles: 4\n' >> "$check/job.yaml"
fi

# Prove the mutant's netlist equal to the original; only exit 0 passes
echo "equivalence: proving, up to $budget s"
(cd "$check" && eqcheck --config job.yaml) > "$out/proof.log" 2>&1
status=$?
grep -E 'Verdict:' "$out/proof.log" | tail -n 1
rm -rf "$check/in/stages" "$out/syn"
exit "$status"

#!/usr/bin/env bash
# Run one top-level test on a prebuilt coverage binary
# Arguments: "<defines>" <workdir> <seed> <plusargs...>
set -uo pipefail

defines=$1
workdir=$2
seed=$3
shift 3

# Pick the binary of the build named by the configuration define
config=
for define in $defines; do
  case "$define" in
    +define+CUR_CFG=*) config=${define#+define+CUR_CFG=} ;;
  esac
done
case "$config" in
  CfgDefault) build=default ;;
  CfgReduced) build=reduced ;;
  CfgSmallest) build=smallest ;;
  CfgLargest) build=largest ;;
  CfgTraining) build=train ;;
  CfgTrainingReduced) build=train_reduced ;;
  CfgTrainingSmallest) build=train_smallest ;;
  CfgTrainingLargest) build=train_largest ;;
  *)
    echo "Error: no coverage build for '$defines'"
    exit 2
    ;;
esac
binary=${COV_DIR:-build/cov}/$build/obj/sim
if [ ! -x "$binary" ]; then
  echo "Error: coverage binary $binary not built"
  exit 2
fi

# Leave error counting to the testbench, and write coverage into the test's own folder
"$binary" +verilator+seed+"$((seed + 1))" +verilator+error+limit+1000000000 \
  +verilator+coverage+file+"$workdir/coverage.dat" "$@" >"$workdir/verilator.log" 2>&1
status=$?
cat "$workdir/verilator.log"

# Verilator exits 0 after failed assertions, so look for them in the log
if grep -q "Assertion failed" "$workdir/verilator.log"; then
  echo "TB FAIL: assertion failures"
  exit 1
fi
exit "$status"

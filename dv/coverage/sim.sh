#!/usr/bin/env bash
# Run one top-level test on a prebuilt coverage binary
# Arguments: +define+CUR_CFG=<config> <workdir> <seed> <plusargs...>
set -uo pipefail

define=$1
workdir=$2
seed=$3
shift 3

# Pick the binary of the build named by the configuration define
case "${define#+define+CUR_CFG=}" in
  CfgDefault) build=default ;;
  CfgReduced) build=reduced ;;
  CfgSmallest) build=smallest ;;
  CfgLargest) build=largest ;;
  *)
    echo "Error: no coverage build for '$define'"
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

#!/usr/bin/env bash
# Line, branch and cover point coverage of the top-level tests under Verilator
set -euo pipefail
cd "$(dirname "$0")/../.."

COV_DIR=${COV_DIR:-build/cov}
COV_BUILDS=${COV_BUILDS:-default reduced}
PY=${PY:-python3}
export COV_DIR

declare -A CONFIG=([default]=CfgDefault [reduced]=CfgReduced [smallest]=CfgSmallest [largest]=CfgLargest)
start=$(date +%s)
mkdir -p "$COV_DIR"

# Build one binary per build
for b in $COV_BUILDS; do
  echo "coverage: building $b"
  mkdir -p "$COV_DIR/$b"
  # Compile without C++ optimization: the generated code is large and a build at -Os takes
  # about 15 minutes, against a few seconds per test saved
  if ! verilator --binary --timing --assert --coverage-line --coverage-user \
    --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --build-jobs "$(nproc)" --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --Mdir "$COV_DIR/$b/obj" -o sim --top-module tb_top +define+CUR_CFG="${CONFIG[$b]}" \
    -f rtl/cur_sls_infer.f -f dv/tb/tb.f dv/coverage/cover.sv >"$COV_DIR/$b/build.log" 2>&1; then
    tail -20 "$COV_DIR/$b/build.log"
    echo "coverage: FAIL, build $b did not compile (log $COV_DIR/$b/build.log)"
    exit 1
  fi
done

# Run the top-level tests on the prebuilt binaries
build_args=()
for b in $COV_BUILDS; do build_args+=(--build "$b"); done
rm -rf "$COV_DIR/runs"
echo "coverage: running the top-level tests"
set +e
CUR_BUILD_DIR="$COV_DIR/runs" \
  CUR_SIM='bash dv/coverage/sim.sh {defines} {workdir} {seed} {plusargs}' \
  CUR_SIM_RANDOM_INIT='+verilator+rand+reset+2' \
  "$PY" dv/run_tests.py --no-unit "${build_args[@]}" ${COV_TEST_ARGS:-} 2>&1 | tee "$COV_DIR/tests.log"
tests_status=${PIPESTATUS[0]}
set -e

# Every simulation must have written its coverage data
missing=0
runs=0
for dir in "$COV_DIR"/runs/*/; do
  [ -f "$dir/sim.log" ] || continue
  runs=$((runs + 1))
  if [ ! -s "$dir/coverage.dat" ]; then
    echo "coverage: no coverage data from $dir"
    missing=$((missing + 1))
  fi
done
if [ "$runs" -eq 0 ]; then
  echo "coverage: FAIL, no test ran"
  exit 1
fi

# Merge and summarize
echo "coverage: merging $runs runs"
verilator_coverage --write "$COV_DIR/merged.dat" "$COV_DIR"/runs/*/coverage.dat
verilator_coverage --write-info "$COV_DIR/coverage.info" "$COV_DIR/merged.dat"
set +e
"$PY" dv/coverage/summary.py "$COV_DIR/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --missed "$COV_DIR/missed.txt" | tee "$COV_DIR/summary.txt"
summary_status=${PIPESTATUS[0]}
set -e
echo "coverage: $(($(date +%s) - start)) s, report $COV_DIR/summary.txt, uncovered points $COV_DIR/missed.txt"

status=0
if [ "$tests_status" -ne 0 ]; then
  echo "coverage: FAIL, some tests failed"
  status=1
fi
if [ "$missing" -ne 0 ]; then
  echo "coverage: FAIL, $missing runs wrote no coverage data"
  status=1
fi
if [ "$summary_status" -ne 0 ]; then
  status=1
fi
[ "$status" -eq 0 ] && echo "coverage: PASS"
exit "$status"

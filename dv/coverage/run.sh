#!/usr/bin/env bash
# Line, branch and cover point coverage of the top-level tests under Verilator
set -euo pipefail
cd "$(dirname "$0")/../.."

COV_DIR=${COV_DIR:-build/cov}
COV_BUILDS=${COV_BUILDS:-default reduced train}
PY=${PY:-python3}
export COV_DIR

declare -A CONFIG=([default]=CfgDefault [reduced]=CfgReduced [smallest]=CfgSmallest [largest]=CfgLargest
  [train]=CfgTraining [train_reduced]=CfgTrainingReduced [train_smallest]=CfgTrainingSmallest
  [train_largest]=CfgTrainingLargest)
start=$(date +%s)
mkdir -p "$COV_DIR"

# Build one binary per build, all at once so that one build's elaboration overlaps another's
# compile
build_one() {
  local b=$1
  local files=rtl/cur_sls_infer.f
  local defines=+define+CUR_CFG="${CONFIG[$b]}"
  local cover=dv/coverage/cover.sv
  mkdir -p "$COV_DIR/$b"

  # Pick the top of the variant
  if [[ $b == train* ]]; then
    files=rtl/cur_sls_train.f
    defines="$defines +define+CUR_TRAIN"
    cover=dv/coverage/cover_train.sv
  fi

  # Compile without C++ optimization: the generated code is large and a build at -Os takes
  # about 15 minutes, against a few seconds per test saved
  verilator --binary --timing --assert --coverage-line --coverage-user \
    --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --build-jobs "$(nproc)" --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --Mdir "$COV_DIR/$b/obj" -o sim --top-module tb_top $defines \
    -f "$files" -f dv/tb/tb.f $cover >"$COV_DIR/$b/build.log" 2>&1
}

declare -A build_pid
for b in $COV_BUILDS; do
  echo "coverage: building $b"
  build_one "$b" &
  build_pid[$b]=$!
done
build_failed=0
for b in $COV_BUILDS; do
  if wait "${build_pid[$b]}"; then
    echo "coverage: built $b in $(($(date +%s) - start)) s"
  else
    tail -20 "$COV_DIR/$b/build.log"
    echo "coverage: FAIL, build $b did not compile (log $COV_DIR/$b/build.log)"
    build_failed=1
  fi
done
[ "$build_failed" -eq 0 ] || exit 1

# Run the top-level tests on the prebuilt binaries. The row-hazard stress runs are left out because
# each takes over ten minutes on this build and adds no line, branch or cover point to the other
# tests. bwd_same_row is one of them: its updates of one row run one after another for over
# 500,000 cycles.
COV_SKIP=${COV_SKIP-bwd_same_row bwd_parked_full bwd_hash_collide same_row_release}
build_args=()
for b in $COV_BUILDS; do build_args+=(--build "$b"); done
only_args=()
if [ -n "$COV_SKIP" ] && [[ " ${COV_TEST_ARGS:-} " != *" --only "* ]]; then
  for t in $("$PY" dv/run_tests.py --list | awk '$1 !~ /\// {print $1}'); do
    [[ " $COV_SKIP " == *" $t "* ]] || only_args+=(--only "$t")
  done
fi
rm -rf "$COV_DIR/runs"
echo "coverage: running the top-level tests"
set +e
CUR_BUILD_DIR="$COV_DIR/runs" \
  CUR_SIM='bash dv/coverage/sim.sh "{defines}" {workdir} {seed} {plusargs}' \
  CUR_SIM_RANDOM_INIT='+verilator+rand+reset+2' \
  "$PY" dv/run_tests.py --no-unit "${build_args[@]}" "${only_args[@]}" ${COV_TEST_ARGS:-} 2>&1 | tee "$COV_DIR/tests.log"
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

# Summarize each variant on its own
for variant in infer train; do
  data=()
  for dir in "$COV_DIR"/runs/*/; do
    [ -s "$dir/coverage.dat" ] || continue
    kind=infer
    [[ $(basename "$dir") == *.train* ]] && kind=train
    if [ "$kind" = "$variant" ]; then data+=("$dir/coverage.dat"); fi
  done
  [ "${#data[@]}" -ne 0 ] || continue
  echo "coverage: $variant variant, ${#data[@]} runs"
  verilator_coverage --write "$COV_DIR/merged_$variant.dat" "${data[@]}"
  "$PY" dv/coverage/summary.py "$COV_DIR/merged_$variant.dat" --exclusions dv/coverage/exclusions.txt \
    --missed "$COV_DIR/missed_$variant.txt" >"$COV_DIR/summary_$variant.txt" || true
  grep -E "^(total|cover points)" "$COV_DIR/summary_$variant.txt" || true
done

# Merge both variants and summarize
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

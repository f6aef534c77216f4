#!/usr/bin/env bash
# Line, branch and cover point coverage of the top-level tests under Verilator
set -euo pipefail
cd "$(dirname "$0")/../.."

COV_DIR=${COV_DIR:-build/cov}
COV_JOBS=${COV_JOBS:-$(nproc)}
COV_RUNS=${COV_RUNS:-dv/coverage/runs.txt}
COV_OPT=${COV_OPT:--Og}
COV_OPT_TRAIN=${COV_OPT_TRAIN:--Og}
COV_GROUPS=${COV_GROUPS:-4}
PY=${PY:-python3}
ERROR_LINES='error|killed|no space|fatal|internal compiler error|segmentation fault'
export COV_DIR

declare -A CONFIG=([default]=CfgDefault [reduced]=CfgReduced [smallest]=CfgSmallest [largest]=CfgLargest
  [train]=CfgTraining [train_reduced]=CfgTrainingReduced [train_smallest]=CfgTrainingSmallest
  [train_largest]=CfgTrainingLargest)
start=$(date +%s)
mkdir -p "$COV_DIR"

# List the runs, longest first: those of the committed list, or with COV_ALL=1 every top-level
# test on the three coverage builds except the row-hazard stress runs
runs=()
if [ "${COV_ALL:-0}" = 1 ]; then
  # Each skipped run takes over ten minutes on this build and adds no line, branch or cover point
  # to the other tests. bwd_same_row updates one row one update after another for over 500,000
  # cycles.
  skip=" bwd_same_row bwd_parked_full bwd_hash_collide same_row_release "
  while read -r test builds _; do
    [[ $skip == *" $test "* ]] && continue
    for build in ${builds//,/ }; do
      case $build in default | reduced | train) runs+=("$test $build") ;; esac
    done
  done < <("$PY" dv/run_tests.py --list | awk '$1 !~ /\//')
else
  while read -r test build _; do
    runs+=("$test $build")
  done < <(grep -v '^#' "$COV_RUNS" 2>/dev/null)
fi
if [ "${#runs[@]}" -eq 0 ]; then
  echo "coverage: FAIL, no runs listed"
  exit 1
fi
builds=$(printf '%s\n' "${runs[@]}" | awk '{print $2}' | sort -u)
echo "coverage: ${#runs[@]} runs on the $(echo $builds | sed 's/ /, /g') builds, $COV_JOBS at a time"

# Build one binary per build. Both models' code is compiled at -Og, which for the training model
# takes two thirds of the compile time of -O1 for about a tenth more run time (see Verification,
# Coverage). The code that runs once at the start stays at -O0 and the simulator's runtime library
# at -O1. The model's hundred or so files are joined into four of each kind, because each file
# otherwise loads the precompiled header of the whole model, and the default build's compile took
# 403 s of processor time instead of 340 s. The configuration file turns off line and branch
# coverage outside the RTL.
build_one() {
  local b=$1
  local files=rtl/cur_sls_infer.f
  local defines=+define+CUR_CFG="${CONFIG[$b]}"
  local cover=dv/coverage/cover.sv
  local opt=$COV_OPT
  mkdir -p "$COV_DIR/$b"

  # Pick the top of the variant
  if [[ $b == train* ]]; then
    files=rtl/cur_sls_train.f
    defines="$defines +define+CUR_TRAIN"
    cover=dv/coverage/cover_train.sv
    opt=$COV_OPT_TRAIN
  fi

  verilator --binary --timing --assert --coverage-line --coverage-user \
    --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --build-jobs "$2" --output-groups "$COV_GROUPS" \
    -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --Mdir "$COV_DIR/$b/obj" -o sim --top-module tb_top $defines \
    dv/coverage/coverage.vlt -f "$files" -f dv/tb/tb.f $cover dv/coverage/cover_cache.sv \
    dv/coverage/cover_cache_internal.sv >"$COV_DIR/$b/build.log" 2>&1
}

# Print the free disk of the build folder and the available memory
resources() {
  echo "coverage: $(df -Pm "$COV_DIR" | awk 'NR == 2 {print $4}') MB free disk," \
    "$(awk '/^MemAvailable:/ {print int($2 / 1024)}' /proc/meminfo) MB available memory"
}

# Print the compiler's own error lines of a failed build, then the end of its log. A tail
# alone can miss them, because make and Verilator print their own errors after the compiler's.
show_errors() {
  grep -i -E "$ERROR_LINES" "$1" | head -40
  echo "coverage: last lines of $1"
  tail -5 "$1"
}

# Delete a build's objects and precompiled headers once its binary exists, to free disk
drop_objects() {
  local obj=$COV_DIR/$1/obj
  [ -x "$obj/sim" ] || return 0
  local before
  before=$(du -sm "$obj" | cut -f1)
  find "$obj" -type f \( -name '*.o' -o -name '*.a' -o -name '*.gch' \) -delete
  echo "coverage: $1 objects deleted, $before MB down to $(du -sm "$obj" | cut -f1) MB"
}

# Build all at once, sharing the jobs, so that one build's elaboration overlaps another's compile
declare -A build_pid
count=$(echo $builds | wc -w)
for b in $builds; do
  echo "coverage: building $b"
  build_one "$b" "$(((COV_JOBS + count - 1) / count))" &
  build_pid[$b]=$!
done

# Take each build as it ends, so that its objects go while the other build compiles
build_failed=0
while [ "${#build_pid[@]}" -gt 0 ]; do
  done_pid=""
  status=0
  wait -n -p done_pid "${build_pid[@]}" || status=$?
  if [ -z "$done_pid" ]; then
    echo "coverage: FAIL, lost track of the builds ${!build_pid[*]}"
    exit 1
  fi
  for b in "${!build_pid[@]}"; do
    [ "${build_pid[$b]}" = "$done_pid" ] || continue
    unset "build_pid[$b]"
    if [ "$status" -eq 0 ]; then
      echo "coverage: built $b in $(($(date +%s) - start)) s"
      drop_objects "$b"
    else
      show_errors "$COV_DIR/$b/build.log"
      echo "coverage: FAIL, build $b did not compile (log $COV_DIR/$b/build.log)"
      resources
      build_failed=1
    fi
  done
done
[ "$build_failed" -eq 0 ] || exit 1

# Run one test on one prebuilt binary
run_one() {
  local test=$1 build=$2 log=$COV_DIR/logs/$1.$2.log
  if CUR_BUILD_DIR="$COV_DIR/runs" \
    CUR_SIM='bash dv/coverage/sim.sh "{defines}" {workdir} {seed} {plusargs}' \
    CUR_SIM_RANDOM_INIT='+verilator+rand+reset+2' \
    "$PY" dv/run_tests.py --no-unit --only "$test" --build "$build" --jobs 1 >"$log" 2>&1; then
    grep -E "^(PASS|known issue)" "$log" || true
  else
    grep -E "^(FAIL|unknown test)" "$log" || tail -3 "$log"
    echo "coverage: $test on $build failed (log $log)"
    return 1
  fi
}

# Run the tests, a few at a time
rm -rf "$COV_DIR/runs" "$COV_DIR/logs"
mkdir -p "$COV_DIR/runs" "$COV_DIR/logs"
echo "coverage: running the top-level tests"
running=0
tests_failed=0
for entry in "${runs[@]}"; do
  if [ "$running" -ge "$COV_JOBS" ]; then
    wait -n || tests_failed=$((tests_failed + 1))
    running=$((running - 1))
  fi
  run_one $entry &
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  wait -n || tests_failed=$((tests_failed + 1))
  running=$((running - 1))
done
cat "$COV_DIR"/logs/*.log > "$COV_DIR/tests.log"

# Every listed run must have written its coverage data
missing=0
for entry in "${runs[@]}"; do
  read -r test build <<<"$entry"
  if [ ! -s "$COV_DIR/runs/$test.$build/coverage.dat" ]; then
    echo "coverage: no coverage data from $test on $build"
    missing=$((missing + 1))
  fi
done

# Summarize each variant on its own
variant_data=()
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
  cover=dv/coverage/cover.sv
  [ "$variant" = train ] && cover=dv/coverage/cover_train.sv
  verilator_coverage --write "$COV_DIR/merged_$variant.dat" "${data[@]}"
  variant_data+=("$COV_DIR/merged_$variant.dat")
  "$PY" dv/coverage/summary.py "$COV_DIR/merged_$variant.dat" --exclusions dv/coverage/exclusions.txt \
    --waivers dv/coverage/cover_waivers.txt --part --cover-file "$cover" --cover-file dv/coverage/cover_cache.sv \
    --cover-file dv/coverage/cover_cache_internal.sv \
    --missed "$COV_DIR/missed_$variant.txt" >"$COV_DIR/summary_$variant.txt" || true
  grep -E "^(total|cover points)" "$COV_DIR/summary_$variant.txt" || true
done

# Merge both variants and summarize. The merge of the two variants' merged files is the same,
# byte for byte, as that of all runs, and reads each run's data once instead of twice.
echo "coverage: merging ${#runs[@]} runs"
set +e
verilator_coverage --write "$COV_DIR/merged.dat" "${variant_data[@]}" &&
  verilator_coverage --write-info "$COV_DIR/coverage.info" "$COV_DIR/merged.dat" &&
  "$PY" dv/coverage/summary.py "$COV_DIR/merged.dat" --exclusions dv/coverage/exclusions.txt --waivers dv/coverage/cover_waivers.txt \
    --missed "$COV_DIR/missed.txt" | tee "$COV_DIR/summary.txt"
summary_status=${PIPESTATUS[0]}
set -e
echo "coverage: $(($(date +%s) - start)) s, report $COV_DIR/summary.txt, uncovered points $COV_DIR/missed.txt"

status=0
if [ "$tests_failed" -ne 0 ]; then
  echo "coverage: FAIL, $tests_failed runs failed"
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

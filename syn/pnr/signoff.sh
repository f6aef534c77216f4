#!/usr/bin/env bash
# Netlist sign-off checks

set -u

usage() {
  echo "usage: $0 equivalence|gate-level|result TOP NETLIST OUT_DIR [HINTS_DIR]" >&2
  exit 2
}

[ $# -ge 4 ] || usage
step=$1
top=$2
netlist=$3
out=$4
hints=${5:-}
build=${top#cur_build_}
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Fill in a command template from the make include
fill() {
  local text=$1
  shift
  while [ $# -ge 2 ]; do
    text=${text//\{$1\}/$2}
    shift 2
  done
  printf '%s' "$text"
}

# Record one key and value of the result
record() {
  echo "$1 $2" >> "$out/$3.txt"
}

equivalence() {
  local work=$out/equivalence
  local list status start seconds
  : "${CUR_EQ_REF:?reference command template not set}"
  : "${CUR_EQ_RUN:?equivalence command not set}"
  : "${CUR_EQ_JOB:?job template not set}"
  rm -rf "$work" "$out/equivalence.txt"
  mkdir -p "$work/in"
  record netlist "$netlist" equivalence

  # Copy the inputs below the working folder, since the checker takes no link and nothing beside it
  if [ ! -f "$netlist" ]; then
    echo "signoff: no netlist $netlist"
    record equivalence missing-netlist equivalence
    return 1
  fi
  echo "signoff: equivalence of $netlist with the RTL of $top"
  cp "$netlist" "$work/in/net.v"
  if [ -n "$hints" ] && [ -d "$hints" ]; then
    cp -r "$hints" "$work/in/stages"
  fi

  # Write the reference of the RTL, from a build or from the wrapper of one unit
  if [[ $build == train_* || $top == cur_unit_train_* ]]; then
    list=rtl/cur_sls_train.f
  else
    list=rtl/cur_sls_infer.f
  fi
  source=syn/builds/$top.sv
  if [ ! -f "$root/$source" ]; then
    source=syn/units/$top.sv
  fi
  echo "signoff: writing the reference"
  if ! (cd "$root" && eval "$(fill "$CUR_EQ_REF" top "$top" out "$work/in/ref.v" \
      files "-f $list $source")") > "$work/ref.log" 2>&1; then
    tail -20 "$work/ref.log"
    record equivalence reference-failed equivalence
    return 1
  fi

  # Fill in the job, without hints where synthesis left none
  fill "$(cat "$root/$CUR_EQ_JOB")" top "$top" libs "${CUR_EQ_LIBS:-}" \
    budget "${CUR_EQ_BUDGET:-3600}" threads "${CUR_EQ_THREADS:-2}" \
    memory "${CUR_EQ_MEMORY:-}" > "$work/job.yaml"
  echo >> "$work/job.yaml"
  if [ ! -d "$work/in/stages" ]; then
    sed -i '/^hints:/d' "$work/job.yaml"
  fi
  sed -i '/^budget_rss_gb: *$/d' "$work/job.yaml"

  echo "signoff: proving, up to ${CUR_EQ_BUDGET:-3600} s"
  start=$(date +%s)
  (cd "$work" && eval "$CUR_EQ_RUN") > "$work/run.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  tail -5 "$work/run.log"
  record equivalence_exit "$status" equivalence
  record equivalence_seconds "$seconds" equivalence
  case $status in
    0) record equivalence pass equivalence ;;
    1) record equivalence not-equivalent equivalence ;;
    2) record equivalence no-answer equivalence ;;
    *) record equivalence not-run equivalence ;;
  esac
  echo "signoff: equivalence exit $status after $seconds s"
  [ "$status" = 0 ]
}

gate_level() {
  local status
  : "${CUR_SIM:?simulator command template not set}"
  : "${PY:?python not set}"
  rm -f "$out/gate_level.txt" "$out/gate_level.json"
  record netlist "$netlist" gate_level
  echo "signoff: gate-level run of $netlist from X"
  # shellcheck disable=SC2086
  (cd "$root" && CUR_BUILD_DIR="$out/gate_level" "$PY" dv/run_tests.py --netlist "$netlist" \
    --build "$build" --jobs 1 --record "$out/gate_level.json" --cells ${CUR_CELLS:-})
  status=$?

  # Copy the figures of each test into the result
  "$PY" - "$out/gate_level.json" "$out/gate_level.txt" "$status" <<'PYTHON'
import json
import os
import sys

records = []
if os.path.exists(sys.argv[1]):
    with open(sys.argv[1]) as f:
        records = json.load(f)
with open(sys.argv[2], "a") as out:
    passed = int(sys.argv[3]) == 0 and records and all(r["passed"] for r in records)
    out.write(f"gate_level {'pass' if passed else 'fail'}\n")
    for r in records:
        out.write(f"gate_level_test {r['test']} {'pass' if r['passed'] else 'fail'}\n")
        out.write(f"gate_level_cycles {r['cycles'] or 0}\n")
        out.write(f"gate_level_seconds {r['seconds'] or 0}\n")
        out.write(f"x_check_cycles {r['x_check_cycles'] or 0}\n")
PYTHON
  echo "signoff: gate-level run exit $status"
  [ "$status" = 0 ]
}

# Join both parts, so that a missing part reads as not run
result() {
  local file=$out/result.txt
  {
    echo "top $top"
    echo "netlist $netlist"
    for part in equivalence gate_level; do
      if [ -f "$out/$part.txt" ]; then
        grep -v '^netlist ' "$out/$part.txt"
      else
        echo "$part not-run"
      fi
    done
  } > "$file"
  cat "$file"
  grep -q '^equivalence pass$' "$file" && grep -q '^gate_level pass$' "$file"
}

case $step in
  equivalence) equivalence ;;
  gate-level) gate_level ;;
  result) result ;;
  *) usage ;;
esac

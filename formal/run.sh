#!/usr/bin/env bash
# Formal proofs: every task of every formal/*.sby, one PASS or FAIL line each
set -u
cd "$(dirname "$0")/.."

out=build/formal
jobs=${FORMAL_JOBS:-4}
mkdir -p "$out"

# Check the tools first, because a proof that cannot run has failed
missing=0
for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found"
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  exit 1
fi

# Describe a task by its mode and depth
describe() {
  local file=$1 task=$2 mode depth
  mode=$(sed -n "s/^$task: *mode *//p" "$file")
  depth=$(sed -n "s/^$task: *depth *//p" "$file")
  case $mode in
    bmc) echo "bounded proof, depth $depth cycles from reset" ;;
    prove) echo "full proof" ;;
    cover) echo "every cover reached within $depth cycles" ;;
    *) echo "mode $mode" ;;
  esac
}

# Run one task and leave its verdict next to its log
run_task() {
  local name=$1 task=$2 log=$out/$1_$2.log start rc
  start=$(date +%s)
  (cd formal && sby -f -d "../$out/${name}_$task" "$name.sby" "$task") >"$log" 2>&1
  rc=$?
  echo "$rc $(($(date +%s) - start))" >"$out/${name}_$task.rc"
}

# Start every task, a few at a time
tasks=()
for file in formal/*.sby; do
  name=$(basename "$file" .sby)
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$/d;p}' "$file"); do
    rm -f "$out/${name}_$task.rc"
    tasks+=("$name $task")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      sleep 5
    done
    echo "formal: $name $task started ($(describe "$file" "$task"))"
    run_task "$name" "$task" &
  done
done
wait

# Report each task
failed=0
for entry in "${tasks[@]}"; do
  read -r name task <<<"$entry"
  log=$out/${name}_$task.log
  kind=$(describe "formal/$name.sby" "$task")
  if [ ! -f "$out/${name}_$task.rc" ]; then
    echo "FAIL: $name $task: $kind, no result"
    failed=1
    continue
  fi
  read -r rc seconds <"$out/${name}_$task.rc"
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" "$log"; then
    echo "PASS: $name $task: $kind, $seconds s"
  else
    echo "FAIL: $name $task: $kind, exit $rc, $seconds s, log $log"
    grep -E "failed assertion|[Uu]nreached cover|ERROR|Error" "$log" | head -5 | sed 's/^/  /'
    failed=1
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "FAIL: formal"
  exit 1
fi
echo "PASS: formal"

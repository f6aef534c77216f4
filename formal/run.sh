#!/usr/bin/env bash
# Formal proofs: every task of every formal/*.sby, one PASS or FAIL line each
set -u
cd "$(dirname "$0")/.."

out=build/formal
jobs=${FORMAL_JOBS:-$(nproc)}
only=${FORMAL_TASKS:-}
mkdir -p "$out"

# Start the longest tasks first, so that the jobs end close together. The list is in
# order of processor time, and a task not in it starts after these, in file order.
longest_first="cache_small:fill cache_victim:victim merge_order:order merge_order:credit
  merge_order:bags cache_small:snoop cache_small:log cache_victim:fill split_credit:slots
  merge_deep:deep split_credit:grant cache_victim:cover merge_order:token merge_order:good
  cache_small:cover cache_small:victim merge_deep:cover hazard_own:own hazard_own:order
  split_credit:order merge_order:cover cache_small:log_cover split_credit:cover
  split_credit:credit hazard_own:cover"

# Check the tools first, because a proof that cannot run has failed
missing=0
for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla boolector btormc btorsim; do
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

# Run one task and leave its verdict, wall time and processor time next to its log
run_task() {
  local name=$1 task=$2 log=$out/$1_$2.log start rc cpu stat
  start=$(date +%s)
  (cd formal && sby -f -d "../$out/${name}_$task" "$name.sby" "$task") >"$log" 2>&1
  rc=$?
  read -ra stat < "/proc/$BASHPID/stat"
  cpu=$(((stat[15] + stat[16]) / $(getconf CLK_TCK)))
  echo "$rc $(($(date +%s) - start)) $cpu" >"$out/${name}_$task.rc"
}

# List every task, then put the long ones first
all=()
for file in formal/*.sby; do
  name=$(basename "$file" .sby)
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$/d;p}' "$file"); do
    all+=("$name:$task")
  done
done
tasks=()
for entry in $longest_first; do
  [[ " ${all[*]} " == *" $entry "* ]] && tasks+=("$entry")
done
for entry in "${all[@]}"; do
  [[ " ${tasks[*]} " == *" $entry "* ]] || tasks+=("$entry")
done

# Keep only the tasks that FORMAL_TASKS names, if it is set, and fail on a name that is no task
if [ -n "$only" ]; then
  for entry in $only; do
    if [[ " ${all[*]} " != *" $entry "* ]]; then
      echo "FAIL: no formal task $entry"
      exit 1
    fi
  done
  kept=()
  for entry in "${tasks[@]}"; do
    [[ " $only " == *" $entry "* ]] && kept+=("$entry")
  done
  tasks=("${kept[@]}")
fi

# Start every task, a few at a time
running=0
for entry in "${tasks[@]}"; do
  name=${entry%%:*}
  task=${entry#*:}
  rm -f "$out/${name}_$task.rc"
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  echo "formal: $name $task started ($(describe "formal/$name.sby" "$task"))"
  run_task "$name" "$task" &
  running=$((running + 1))
done
wait

# Report each task
failed=0
total_cpu=0
for entry in "${tasks[@]}"; do
  name=${entry%%:*}
  task=${entry#*:}
  log=$out/${name}_$task.log
  kind=$(describe "formal/$name.sby" "$task")
  if [ ! -f "$out/${name}_$task.rc" ]; then
    echo "FAIL: $name $task: $kind, no result"
    failed=1
    continue
  fi
  read -r rc seconds cpu <"$out/${name}_$task.rc"
  total_cpu=$((total_cpu + cpu))
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" "$log"; then
    echo "PASS: $name $task: $kind, $seconds s, $cpu s of processor time"
  else
    echo "FAIL: $name $task: $kind, exit $rc, $seconds s, log $log"
    grep -E "failed assertion|[Uu]nreached cover|ERROR|Error|Killed|No space left|fatal error" "$log" | head -5 | sed 's/^/  /'
    failed=1
  fi
done
echo "formal: ${#tasks[@]} tasks, $total_cpu s of processor time"

if [ "$failed" -ne 0 ]; then
  echo "FAIL: formal"
  exit 1
fi
echo "PASS: formal"

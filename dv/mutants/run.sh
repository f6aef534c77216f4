#!/usr/bin/env bash
# Mutant test runs
set -uo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
units=${MUTANT_UNITS:-all}
ids=${MUTANT_IDS:-all}
limit=${MUTANT_TIMEOUT:-1800}
jobs=${MUTANT_JOBS:-$(nproc)}
root=$PWD
work=$root/${MUTANT_WORK:-build/mutants}
python=$root/build/venv/bin/python
times=${MUTANT_TIMES:-${table%.tsv}_times.txt}

# Write the start order from the kill and proof times of a mutants log, and stop
if [ -n "${MUTANT_TIMES_FROM:-}" ]; then
  {
    echo "# Seconds from start to kill or proof of each mutant in a full run, longest first; the rows start in this order."
    echo "# Written by MUTANT_TIMES_FROM=$MUTANT_TIMES_FROM bash dv/mutants/run.sh"
    sed -n -E -e 's/^([a-z0-9]+): killed [^ ]+ [^ ]+ by [^ ]+ \(([0-9]+) s\).*$/\2 \1/p' \
      -e 's/^([a-z0-9]+): proved equivalent \(([0-9]+) s\)$/\2 \1/p' "$MUTANT_TIMES_FROM" | sort -k1,1nr -k2,2 |
      awk '{ print $2, $1 }'
  } > "$times"
  rows=$(grep -vc '^#' "$times")
  echo "mutants: $rows times written to $times"
  [ "$rows" -gt 0 ]
  exit
fi

sim=$(make -s -C "$root" print-sim)
rm -rf "$work/results" "$work/groups"
mkdir -p "$work/results" "$work/bin" "$work/groups"

# Stop every running test on a stop of this script, because each leads a process group of its own
stop_tests() {
  local group
  for group in "$work"/groups/*; do
    [ -e "$group" ] && kill -TERM -- "-${group##*/}" 2> /dev/null
  done
  exit 143
}
trap stop_tests INT TERM

# Wrap timeout to record how each timed run in a test script ends. The testbenches stop a hung
# run with their own cycle watchdogs, so the script's wall-clock limit is raised to the mutant's
# limit, which is only a safety net: a run stopped by it is no kill, and neither is a run ended
# by a signal. The wrapped runs stay in the process group of their test, so that the whole test
# can be stopped at once.
real_timeout=$(command -v timeout)
cat > "$work/bin/timeout" <<WRAP
#!/usr/bin/env bash
[[ \$1 =~ ^[0-9.]+[smhd]?$ ]] && shift
"$real_timeout" --foreground "$limit" "\$@"
status=\$?
[ "\$status" -ne 0 ] && [ -n "\${MUTANT_RUNS:-}" ] && echo "\$status \$*" >> "\$MUTANT_RUNS"
exit "\$status"
WRAP
chmod +x "$work/bin/timeout"

# Testbench messages of a failed set-up rather than a failed check
setup_failure='cannot open|cannot write|no test program given|no scenario in|bad scenario header|bad (load|row) line|unknown program command|no [+]dir'

# List the outcome of every simulation of a test that has ended, oldest first, or with "all"
# also of those still running or stopped from outside
outcomes() {
  local runs
  if [ "${2:-}" = all ]; then
    runs=$(ls -1dtr "$1"/sims/run.* 2> /dev/null)
  else
    runs=$(ls -1tr "$1"/sims/run.*/exit 2> /dev/null | xargs -r -n 1 dirname)
  fi
  [ -n "$runs" ] || return 0
  "$python" "$root/tools/mutant_outcome.py" $runs
}

# Print the first run that a check of the testbench failed, even if it is still going
first_kill() {
  outcomes "$1" all | awk -F'\t' -v setup="$setup_failure" \
    '($2 == "assertion" || $2 == "error" || $2 == "fatal") && $4 !~ setup { print; exit }'
}

# Name the check behind one outcome line
check_name() {
  local run kind place message
  IFS=$'\t' read -r run kind place message <<< "$1"
  case $kind:$message in
    error:*watchdog* | fatal:*watchdog*) echo "cycle watchdog at $place: $message" ;;
    assertion:*) echo "assertion at $place: $message" ;;
    error:*) echo "\$error at $place: $message" ;;
    fatal:*) echo "\$fatal at $place: $message" ;;
  esac
}

# Keep a mutant's logs and remove its copy of the tree
keep_logs() {
  local id=$1 copy=$2 run=${3:-} result=$work/results/$1
  cp "$copy/test.log" "$result.test.log" 2> /dev/null
  cp "$copy/build.log" "$result.build.log" 2> /dev/null
  outcomes "$copy" all | sed "s|$copy/||" > "$result.runs"
  [ -n "$run" ] && head -n 5000 "$run/log" > "$result.sim.log"

  # Keep the start of the log of every simulation that did not pass, for a verdict to be checked
  # by hand. An assertion that fails on every cycle can write several hundred megabytes.
  local other
  for other in $(awk -F'\t' -v kill="${run#"$copy"/}" '$2 != "pass" && $1 != kill { print $1 }' "$result.runs"); do
    mkdir -p "$result.sims"
    head -n 5000 "$copy/$other/log" > "$result.sims/$(basename "$other").log" 2> /dev/null
  done
  rm -rf "$copy"
}

# Processor seconds of a test's processes that a stop leaves to no parent of the script: every
# member of its process group but the leader and the test script, with their reaped children
stranded_cpu() {
  cat /proc/[0-9]*/stat 2> /dev/null | awk -v group="$1" -v tick="$(getconf CLK_TCK)" '{
    pid = $1
    sub(/^.*\) /, "")
    if ($3 == group && pid != group && $2 != group) total += $12 + $13 + $14 + $15
  } END { printf "%d", total / tick }'
}

run_one() {
  local id=$1 file=$2 line=$3 operator=$4 test=$5
  local copy=$work/$id result=$work/results/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools syn formal Makefile "$copy"/
  mkdir -p "$copy/build"
  ln -s "$root/build/venv" "$copy/build/venv"

  # Apply the fault at its line, or where the old text moved to. A fault of several lines has
  # one row per line under one id.
  local row_id row_file row_line row_old row_new
  while IFS=$'\t' read -r row_id _ row_file row_line _ _ row_old row_new _; do
    [ "$row_id" = "$id" ] || continue
    if ! "$python" dv/mutants/apply.py "$copy/$row_file" "$copy/$row_file" "$row_old" "$row_new" \
      "$row_line" 2> /dev/null; then
      echo "gone" > "$result"
      echo "$id: line gone ($row_file:$row_line)"
      rm -rf "$copy"
      return
    fi
  done < "$table"

  # A mutant that does not build is no kill; check each variant whose file list holds the file
  local variant built=0
  for variant in infer:default train:train_default; do
    grep -qx "$file" "$copy/rtl/cur_sls_${variant%%:*}.f" || continue
    if ! (cd "$copy" && slang --quiet --top "cur_build_${variant#*:}" -f "rtl/cur_sls_${variant%%:*}.f" \
      "syn/builds/cur_build_${variant#*:}.sv" >> "$copy/build.log" 2>&1); then
      echo "broken" > "$result"
      echo "$id: does not build"
      keep_logs "$id" "$copy"
      return
    fi
    built=1
  done
  if [ "$built" -eq 0 ]; then
    echo "broken" > "$result"
    echo "$id: $file is in no build's file list"
    keep_logs "$id" "$copy"
    return
  fi

  local cmd
  case $test in
    unit:*) cmd=(bash "dv/unit/${test#unit:}/run.sh") ;;
    *@*) cmd=("$python" dv/run_tests.py --only "${test%@*}" --build "${test#*@}" --jobs 1) ;;
    *) cmd=("$python" dv/run_tests.py --only "$test" --build default --jobs 1) ;;
  esac

  # Run every simulation of the test through the wrapper that keeps its log and end status
  local start=$SECONDS test_pid
  (cd "$copy" && PATH="$work/bin:$PATH" MUTANT_RUNS="$copy/runs" MUTANT_SIMS="$copy/sims" \
    CUR_SIM="bash $root/tools/mutant_sim.sh $sim" CUR_WALL_LIMIT="$limit" \
    CUR_BUILD_DIR="$copy/build/dv" exec "$real_timeout" "$limit" "${cmd[@]}" > "$copy/test.log" 2>&1) &
  test_pid=$!
  touch "$work/groups/$test_pid"

  # Stop the test at the first check of the testbench that fails, which is already a kill.
  # Timeout leads a process group of its own, which holds the test script and its simulations.
  # The logs are read every 2 s, and sooner after a run marks a failure line: 0.1 s after the
  # mark, then at doubling gaps, because a line still being written is read only two lines later.
  local kill_line="" stranded=0 nap marks=() seen=0 tick=0 next=0 step=20
  exec {nap}<> <(:)
  while kill -0 "$test_pid" 2> /dev/null; do
    marks=("$copy"/sims/run.*/failed)
    [ -e "${marks[0]}" ] || marks=()
    if [ "${#marks[@]}" -gt "$seen" ]; then
      seen=${#marks[@]}
      step=1
      next=$((tick + 1))
    fi
    if [ "$tick" -ge "$next" ]; then
      [ "$step" -ge 20 ] && stranded=$(stranded_cpu "$test_pid")
      kill_line=$(first_kill "$copy")
      if [ -n "$kill_line" ]; then
        stranded=$(stranded_cpu "$test_pid")
        kill -TERM -- "-$test_pid" 2> /dev/null
        break
      fi
      next=$((tick + step))
      [ "$step" -lt 20 ] && step=$((step * 2))
      [ "$step" -gt 20 ] && step=20
    fi
    read -r -t 0.1 -u "$nap"
    tick=$((tick + 1))
  done
  exec {nap}<&-
  wait "$test_pid"
  local status=$?

  # Count the simulations that the stop or the wall-clock limit left unreaped, as last sampled
  [ -n "$kill_line" ] || [ "$status" -eq 124 ] || [ "$status" -ge 128 ] || stranded=0

  # Stop any simulation left over after its runner stopped waiting for it
  kill -KILL -- "-$test_pid" 2> /dev/null
  rm -f "$work/groups/$test_pid"
  local cpu stat
  read -ra stat < "/proc/$BASHPID/stat"
  cpu=$(((stat[15] + stat[16]) / $(getconf CLK_TCK) + stranded))
  local seconds=$((SECONDS - start))
  echo "$seconds $cpu" > "$result.seconds"
  [ -n "$kill_line" ] || kill_line=$(first_kill "$copy")

  # Sort the ending
  local all refused others cut_off=0 runner=""
  all=$(outcomes "$copy" all)
  refused=$(awk -F'\t' '$2 == "refused" { print; exit }' <<< "$all")
  others=$(awk -F'\t' -v setup="$setup_failure" '$2 != "pass" && $2 != "refused" {
    if ($2 == "error" || $2 == "fatal") { if ($4 ~ setup) { $2 = "setup" } else next }
    if ($2 == "assertion") next
    print $2 ": " $4 }' <<< "$all" | sort -u | head -n 3 | paste -sd ';' -)
  if [ -f "$copy/runs" ] && awk '$1 == 124 || $1 >= 128 { found = 1 } END { exit !found }' "$copy/runs"; then
    cut_off=1
  fi
  [ "$status" -eq 124 ] || [ "$status" -ge 128 ] && cut_off=1
  grep -q "stopped at the wall-clock limit" "$copy/test.log" && cut_off=1

  # The runner's own checks on a test whose simulations all passed
  if [ -z "$kill_line" ] && [ -z "$refused" ] && [ -z "$others" ] && [ "$cut_off" -eq 0 ] && [ "$status" -ne 0 ]; then
    runner=$(grep -E "^FAIL ${test%@*}: " "$copy/test.log" | grep -oE \
      "(memory lines|beats) differ between builds|[^;]*: [0-9]+, expected [0-9]+|[^;]*requirement [<>]= [0-9.]+ \(missed\)" |
      head -n 1 | sed 's/^ *//')
  fi

  local kill_run=""
  [ -n "$kill_line" ] && kill_run=$(cut -f1 <<< "$kill_line")
  if [ -n "$kill_line" ]; then
    echo "killed" > "$result"
    echo "$id: killed $file:$line $operator by $test ($seconds s), $(check_name "$kill_line")"
  elif [ -n "$runner" ]; then
    echo "killed" > "$result"
    echo "$id: killed $file:$line $operator by $test ($seconds s), runner check: $runner"
  elif [ -n "$refused" ]; then
    echo "broken" > "$result"
    echo "$id: does not build in the simulator: $(cut -f4 <<< "$refused")"
  elif [ "$status" -eq 0 ]; then
    echo "survived" > "$result"
    echo "$id: SURVIVED $file:$line $operator against $test"
  elif [ "$cut_off" -eq 1 ]; then
    echo "unresolved" > "$result"
    echo "$id: NO VERDICT $file:$line $operator against $test: stopped by the wall-clock limit of $limit s or a signal, which is no kill${others:+ ($others)}"
  else
    echo "unresolved" > "$result"
    echo "$id: NO VERDICT $file:$line $operator against $test: the test failed without a check of the testbench (${others:-$(grep -v '^ *$' "$copy/test.log" | tail -n 1)})"
  fi
  keep_logs "$id" "$copy" "$kill_run"
}

# Prove an equivalent mutant equal to the original
run_equiv() {
  local id=$1 start=$SECONDS
  if bash dv/mutants/equiv.sh "$id" > "$work/results/$id.log" 2>&1; then
    echo "equivalent" > "$work/results/$id"
    echo "$id: proved equivalent ($((SECONDS - start)) s)"
  else
    echo "survived" > "$work/results/$id"
    echo "$id: SURVIVED (equivalence not proved, see $work/results/$id.log)"
  fi
}

# Start the rows with the longest recorded kill times first, and rows without one before them
order=$(awk -F'\t' 'FILENAME == ARGV[1] { if ($0 !~ /^#/) { split($0, f, " "); seconds[f[1]] = f[2] }; next }
  $1 !~ /^#/ && $1 != "id" && !seen[$1]++ { print ($1 in seconds ? seconds[$1] : 1000000), FNR, $1 }' \
  <(cat "$times" 2>/dev/null) "$table" | sort -k1,1nr -k2,2n | cut -d' ' -f3)

echo "mutants: the faults of $table, each applied to a copy of the RTL, $jobs at a time"
running=0
seen=" "
for id in $order; do
  IFS=$'\t' read -r id unit file line kind operator old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table" | head -n 1)
  seen="$seen$id "
  if [ "$ids" != all ] && ! grep -qw "$id" <<< "$ids"; then
    continue
  fi
  equivalent=0
  grep -qx "$id" dv/mutants/equivalent.txt 2>/dev/null && equivalent=1
  if [ "$equivalent" -eq 0 ] && grep -q "^$id"$'\t' dv/mutants/waivers.tsv 2>/dev/null; then
    echo "waived" > "$work/results/$id"
    echo "$id: waived, with its reason in dv/mutants/waivers.tsv"
    continue
  fi
  if [ "$equivalent" -eq 0 ] && [ "$units" != all ] && ! grep -qw "$unit" <<< "$units"; then
    continue
  fi
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  if [ "$equivalent" -eq 1 ]; then
    run_equiv "$id" < /dev/null &
  else
    run_one "$id" "$file" "$line" "$operator" "$test" < /dev/null &
  fi
  running=$((running + 1))
done
wait

# Count the verdicts of this table's rows
verdicts() {
  local id
  for id in $seen; do
    cat "$work/results/$id" 2> /dev/null
  done
}
killed=$(verdicts | grep -cx killed)
survived=$(verdicts | grep -cx survived)
broken=$(verdicts | grep -cxE 'gone|broken')
unresolved=$(verdicts | grep -cx unresolved)
waived=$(verdicts | grep -cx waived)
equivalent=$(verdicts | grep -cx equivalent)
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $unresolved with no verdict, $waived waived, $broken not built or line gone"
echo "mutants: $(cat "$work"/results/*.seconds 2>/dev/null | awk '{ cpu += $2 } END { printf "%d", cpu }') s of processor time in the test runs"
[ "$survived" -eq 0 ] && [ "$unresolved" -eq 0 ] && [ "$killed" -gt 0 ] && [ "$waived" -le 2 ]

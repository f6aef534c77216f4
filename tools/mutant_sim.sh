#!/usr/bin/env bash
# Mutant test simulation
set -u

# Give each run a folder of its own under MUTANT_SIMS
runs=${MUTANT_SIMS:?MUTANT_SIMS is not set}
mkdir -p "$runs"
run=$(mktemp -d "$runs/run.XXXXXX")
printf '%s\n' "$*" > "$run/command"

# Run poppy with its end status and a copy of its output. A mark file beside the log tells the
# mutant script at once that a failure line may have come, so that it reads the log then. The
# search ends at the first such line, and tee -p keeps writing the log and the output after it.
"$@" --status "$run/status" --status-ended 2>&1 |
  tee -p "$run/log" >(grep -qm 1 -E '^(ERROR|FATAL): ' && : > "$run/failed")
code=${PIPESTATUS[0]}

# Write the exit code last, because its presence marks the run as ended
echo "$code" > "$run/exit.tmp"
mv "$run/exit.tmp" "$run/exit"
exit "$code"

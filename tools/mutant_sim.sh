#!/usr/bin/env bash
# Mutant test simulation
set -u

# Give each run a folder of its own under MUTANT_SIMS
runs=${MUTANT_SIMS:?MUTANT_SIMS is not set}
mkdir -p "$runs"
run=$(mktemp -d "$runs/run.XXXXXX")
printf '%s\n' "$*" > "$run/command"

# Run poppy with its end status and a copy of its output
"$@" --status "$run/status" --status-ended 2>&1 | tee "$run/log"
code=${PIPESTATUS[0]}

# Write the exit code last, because its presence marks the run as ended
echo "$code" > "$run/exit.tmp"
mv "$run/exit.tmp" "$run/exit"
exit "$code"

#!/usr/bin/env bash
# Update write merge test: row and state writes in order, and halts during traffic and out of reset
set -u
cd "$(dirname "$0")/../../.."

# Take the simulator command from the environment or from the tool settings
SIM_CMD=${CUR_SIM:-$(sed -n 's/^SIM_CMD *?= *//p' tools/tools.mk)}
if [ -z "$SIM_CMD" ]; then
  echo "FAIL: no simulator command"
  exit 1
fi

# Keep compiled images between runs, and stop a hung simulator at a generous limit
CACHE=${CUR_SIM_CACHE:-build/dv/cache}
LIMIT=${CUR_WALL_LIMIT:-1800}
mkdir -p "$CACHE"

failed=0
run() {
  local seed=$1 plusargs=$2 log cmd
  log=$(mktemp)
  cmd=${SIM_CMD//\{files\}/dv/unit/update_write/update_write.f}
  cmd=${cmd//\{top\}/tb_update_write}
  cmd=${cmd//\{defines\}/}
  cmd=${cmd//\{plusargs\}/$plusargs}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "update_write: seed $seed $plusargs"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^\[|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "update_write: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

run 1 +gap=30
run 2 +gap=0
run 3 +gap=70

if [ "$failed" -eq 0 ]; then
  echo "PASS: update write merge tests"
else
  echo "FAIL: update write merge tests"
  exit 1
fi

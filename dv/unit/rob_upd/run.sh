#!/usr/bin/env bash
# Reorder buffer test of update reads mixed with reducer reads on port 0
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
  cmd=${SIM_CMD//\{files\}/dv/unit/rob_upd/rob_upd.f}
  cmd=${cmd//\{top\}/tb_rob_upd}
  cmd=${cmd//\{defines\}/}
  cmd=${cmd//\{plusargs\}/$plusargs}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "rob_upd: seed $seed $plusargs"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^delivered|^side bits|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "rob_upd: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

run 1 "+reads=3000"
run 2 "+reads=3000 +fail=0"
run 3 "+reads=3000 +fail=30"

if [ "$failed" -eq 0 ]; then
  echo "PASS: rob_upd unit tests"
else
  echo "FAIL: rob_upd unit tests"
  exit 1
fi

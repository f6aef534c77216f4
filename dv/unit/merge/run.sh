#!/usr/bin/env bash
# Merge unit test: a deep-stack run, then short runs on other lane and reducer counts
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
  local seed=$1 deep=$2 log cmd
  shift 2
  log=$(mktemp)
  cmd=${SIM_CMD//\{files\}/dv/unit/merge/merge.f}
  cmd=${cmd//\{top\}/tb_merge}
  cmd=${cmd//\{defines\}/$*}
  cmd=${cmd//\{plusargs\}/+deep=$deep}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "merge: seed $seed, stack depth $deep $*"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^\[|^idle|^deepest|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "merge: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

run 1 20
run 2 12 -G Reducers=8 -G Lanes=16
run 3 12 -G Reducers=16 -G Lanes=32
run 4 10 -G Reducers=2 -G Lanes=8

if [ "$failed" -eq 0 ]; then
  echo "PASS: merge unit tests"
else
  echo "FAIL: merge unit tests"
  exit 1
fi

#!/usr/bin/env bash
# Hazard table unit test: the shipped size, then small tables where every index collides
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
  local seed=$1 log cmd
  shift
  log=$(mktemp)
  cmd=${SIM_CMD//\{files\}/dv/unit/hazard/hazard.f}
  cmd=${cmd//\{top\}/tb_hazard}
  cmd=${cmd//\{defines\}/$*}
  cmd=${cmd//\{plusargs\}/}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "hazard: seed $seed $*"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^\[|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "hazard: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

run 1
run 2 -G Entries=4 -G Places=4 -G IndexW=8
run 3 -G Entries=8 -G Places=2 -G IndexW=12

if [ "$failed" -eq 0 ]; then
  echo "PASS: hazard unit tests"
else
  echo "FAIL: hazard unit tests"
  exit 1
fi

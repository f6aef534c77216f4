#!/usr/bin/env bash
# Merge unit run of one bag of 2^24 indices at C = 16
set -u
cd "$(dirname "$0")/../../.."

SIM_CMD=${CUR_SIM:-$(sed -n 's/^SIM_CMD *?= *//p' tools/tools.mk)}
if [ -z "$SIM_CMD" ]; then
  echo "FAIL: no simulator command"
  exit 1
fi

# Keep compiled images between runs, and stop a hung simulator at a generous limit
CACHE=${CUR_SIM_CACHE:-build/dv/cache}
LIMIT=${CUR_WALL_LIMIT:-1800}
mkdir -p "$CACHE"

# Simulate 2^20 chunks of 16 indices each
out=${BUILD:-build}/deep_bag
mkdir -p "$out"
log=$out/sim.log
cmd=${SIM_CMD//\{files\}/dv/unit/merge/merge.f}
cmd=${cmd//\{top\}/tb_merge}
cmd=${cmd//\{defines\}/}
cmd=${cmd//\{plusargs\}/+full=20}
cmd=${cmd//\{seed\}/5}
cmd=${cmd//\{cache\}/$CACHE}
echo "deep bag: 2^20 chunks of 16 indices, log $log"
start=$(date +%s)
timeout "$LIMIT" $cmd >"$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

# Report the phase lines and the verdict
grep -E "^\[|^deepest" "$log"
if [ "$status" -eq 0 ] && grep -q "^PASS" "$log"; then
  echo "PASS: deep bag in $seconds s"
else
  grep -vE "^ +Time:" "$log" | grep -iE "error|fail" | head -10
  echo "FAIL: deep bag after $seconds s, exit $status"
  exit 1
fi

#!/usr/bin/env bash
# Cache testbench against a behavioural cache, clean and with each planted fault
set -u
cd "$(dirname "$0")/../../../.."

# Take the simulator command from the environment or from the tool settings
SIM_CMD=${CUR_SIM:-$(sed -n 's/^SIM_CMD *?= *//p' tools/tools.mk)}
if [ -z "$SIM_CMD" ]; then
  echo "FAIL: no simulator command"
  exit 1
fi
CACHE=${CUR_SIM_CACHE:-build/dv/cache}
LIMIT=${CUR_WALL_LIMIT:-1800}
OUT=build/dv/cache_faults
mkdir -p "$CACHE" "$OUT"

# Each fault and the scenario that must catch it
faults="
QUEUED cache_unit_queued_hit_pinned
OWNER cache_unit_duplicate_slverr
FORWARD cache_unit_back_to_back
SNOOP_PENDING cache_unit_snoop
SLOW_SNOOP cache_unit_snoop
INVALIDATE cache_unit_commands
UNPIN cache_unit_commands
CLEAR cache_unit_commands
HITS cache_unit_commands
DISABLE cache_unit_commands
NOALLOC cache_unit_commands
PIN cache_unit_queued_hit_pinned
NOWRAP cache_unit_commands
ERROR cache_unit_duplicate_slverr
RESET cache_unit_queued_hit_pinned
PRIORITY cache_unit_queued_hit_pinned
TAG cache_unit_back_to_back
"

run() {
  local name=$1 defines=$2 log=$OUT/$1.log cmd
  cmd=${SIM_CMD//\{files\}/dv/unit/cache/faults/model.f}
  cmd=${cmd//\{top\}/tb_cache}
  cmd=${cmd//\{defines\}/$defines}
  cmd=${cmd//\{plusargs\}/+scenario=all +reads=2000}
  cmd=${cmd//\{seed\}/1}
  cmd=${cmd//\{cache\}/$CACHE}
  timeout "$LIMIT" $cmd >"$log" 2>&1
}

failed=0
echo "faults: behavioural cache without a fault"
run clean ""
if grep -q "^PASS" "$OUT/clean.log"; then
  echo "  passes"
else
  echo "  fails; see $OUT/clean.log"
  failed=1
fi

# A fault is caught when its scenario fails and the run does not pass
while read -r fault scenario; do
  [ -z "$fault" ] && continue
  run "$fault" "-D FAULT_$fault"
  if grep -q "^PASS" "$OUT/$fault.log"; then
    echo "  $fault: missed"
    failed=1
  elif grep -q "^$scenario: FAIL\|ERROR: .*\] $scenario: " "$OUT/$fault.log"; then
    echo "  $fault: caught by $scenario"
  else
    echo "  $fault: failed elsewhere, not in $scenario"
    failed=1
  fi
done <<<"$faults"

if [ "$failed" -eq 0 ]; then
  echo "PASS: every planted fault caught"
else
  echo "FAIL: cache testbench fault runs"
  exit 1
fi

#!/usr/bin/env bash
# Cache testbench against a behavioural cache with deliberate test bugs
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

# Deliberate test bugs of the behavioural cache (its FAULT_ defines) and the scenarios that must
# fail on each. They exist only to show that the scenarios can fail and are never in the RTL.
faults="
QUEUED cache_unit_queued_hit_pinned cache_unit_cex_queued_hit_victim
INVALID_REUSE cache_unit_queued_hit_pinned cache_unit_cex_queued_hit_invalidated
PENDING_VICTIM cache_unit_cex_pending_victim
OWNER cache_unit_duplicate_slverr cache_unit_cex_fill_owner cache_unit_random
FORWARD cache_unit_back_to_back cache_unit_cex_forwarding
LATE_HIT cache_unit_cex_forwarding
SNOOP_PENDING cache_unit_snoop cache_unit_cex_snoop_at_response cache_unit_cex_drop cache_unit_random
SNOOP_VALID cache_unit_snoop cache_unit_cex_snoop_at_response
SLOW_SNOOP cache_unit_snoop
PIPELINE cache_unit_cex_snoop_in_pipeline
LOOKUP_DROP cache_unit_cex_memory_before_lookup cache_unit_cex_snoop_before_lookup
NO_HOLD cache_unit_r_hold
DROP cache_unit_cex_drop cache_unit_random
INVALIDATE cache_unit_commands
UNPIN cache_unit_commands
CLEAR cache_unit_commands
HITS cache_unit_commands
DISABLE cache_unit_commands
NOALLOC cache_unit_commands
PIN cache_unit_queued_hit_pinned cache_unit_cex_pinned_victim
PIN_LIMIT cache_unit_cex_pin_limit
NOWRAP cache_unit_commands
ERROR cache_unit_duplicate_slverr cache_unit_random
RESET cache_unit_queued_hit_pinned
PRIORITY cache_unit_queued_hit_pinned
TAG cache_unit_back_to_back
"

run() {
  local log=$1 defines=$2 scenario=$3 cmd
  cmd=${SIM_CMD//\{files\}/dv/unit/cache/faults/model.f}
  cmd=${cmd//\{top\}/tb_cache}
  cmd=${cmd//\{defines\}/$defines}
  cmd=${cmd//\{plusargs\}/+scenario=$scenario +reads=2000}
  cmd=${cmd//\{seed\}/1}
  cmd=${cmd//\{cache\}/$CACHE}
  timeout "$LIMIT" $cmd >"$log" 2>&1
}

failed=0
echo "faults: behavioural cache without a test bug"
run "$OUT/clean.log" "" all
if grep -q "^PASS" "$OUT/clean.log"; then
  echo "  passes"
else
  echo "  fails; see $OUT/clean.log"
  failed=1
fi

# Clean runs of the queued-hit scenarios with a short and a long hit wait, since their windows
# must not depend on the arbitration's bound
for wait in 16 64; do
  echo "faults: behavioural cache, hit wait $wait cycles"
  run "$OUT/clean_wait$wait.log" "-D HIT_WAIT=$wait" \
    queued_hit_pinned,cex_queued_hit_victim,cex_queued_hit_invalidated
  if grep -q "^PASS" "$OUT/clean_wait$wait.log"; then
    grep -E "^cache_unit_[a-z_]+: [0-9]+ hit beats of row A" "$OUT/clean_wait$wait.log" |
      sed 's/^/  /'
  else
    echo "  fails; see $OUT/clean_wait$wait.log"
    failed=1
  fi
done

# A test bug is caught by a scenario when the scenario, run alone, fails
while read -r fault scenarios; do
  [ -z "$fault" ] && continue
  for scenario in $scenarios; do
    log=$OUT/${fault}_${scenario#cache_unit_}.log
    run "$log" "-D FAULT_$fault" "${scenario#cache_unit_}"
    if ! grep -q "^PASS" "$log" && grep -q "^$scenario: FAIL\|ERROR: .*\] $scenario: " "$log"; then
      echo "  $fault: caught by $scenario"
    else
      echo "  $fault: not caught by $scenario"
      failed=1
    fi
  done
done <<<"$faults"

if [ "$failed" -eq 0 ]; then
  echo "PASS: every deliberate test bug caught"
else
  echo "FAIL: cache testbench fault runs"
  exit 1
fi

#!/usr/bin/env bash
# Hot-row cache unit tests on three cache sizes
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

# Options for a start from random two-state flop values
RANDOM_INIT=${CUR_SIM_RANDOM_INIT:-$(sed -n 's/^SIM_RANDOM_INIT *?= *//p' tools/tools.mk)}

failed=0
run() {
  local seed=$1 lines=$2 plusargs=$3 init=${4:-} log cmd
  log=$(mktemp)
  cmd="$SIM_CMD $init"
  cmd=${cmd//\{files\}/dv/unit/cache/cache.f}
  cmd=${cmd//\{top\}/tb_cache}
  cmd=${cmd//\{defines\}/-G Lines=$lines}
  cmd=${cmd//\{plusargs\}/$plusargs}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "cache: seed $seed, $lines lines, $plusargs${init:+, random start}"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^cache_unit_[a-z_0-9]+: [0-9]+ (reads|hit beats of row A)|^cache_unit_[a-z_0-9]+: (PASS|FAIL)|^PASS" \
      "$log" | sed 's/^/  /'
  else
    grep -vE "^ +Time:" "$log" | grep -E "^cache_unit|ERROR|FAIL|Error|error" | head -40
    grep -vE "^ +Time:" "$log" | tail -5
    echo "cache: seed $seed, $lines lines failed"
    failed=1
  fi
  rm -f "$log"
}

run 1 256 "+scenario=all +reads=4000"
run 2 256 "+scenario=random +reads=6000"
run 3 256 "+scenario=random +reads=6000"
run 4 1024 "+scenario=all +reads=6000"
run 5 4096 "+scenario=queued_hit_pinned,duplicate_slverr,random +reads=1000"

# Start the cache from random flop values once
if [ -z "$RANDOM_INIT" ]; then
  echo "cache: no random start options"
  failed=1
else
  init=${RANDOM_INIT//\{seed\}/6}
  run 6 256 "+scenario=queued_hit_pinned,snoop,random +reads=2000" "${init//\{dut\}/cur_cache}"
fi

if [ "$failed" -eq 0 ]; then
  echo "PASS: cache unit tests"
else
  echo "FAIL: cache unit tests"
  exit 1
fi

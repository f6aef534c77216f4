#!/usr/bin/env bash
# Backward index stream: the walk alone on random jobs and its position rate at 400 cycles of
# latency, then the index unit with offsets, bag routing and the backward stream together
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
  local top=$1 seed=$2 plusargs=$3 log cmd
  log=$(mktemp)
  cmd=${SIM_CMD//\{files\}/dv/unit/idx_bwd/${top#tb_}.f}
  cmd=${cmd//\{top\}/$top}
  cmd=${cmd//\{defines\}/}
  cmd=${cmd//\{plusargs\}/$plusargs}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "$top: seed $seed $plusargs"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^positions|^backward|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "$top: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

run tb_idx_bwd 1 +jobs=40
run tb_idx_bwd 2 +jobs=40
run tb_idx_bwd 3 +jobs=40
run tb_idx_bwd 4 "+perf=1 +latency=400"
run tb_idx_bwd 5 "+perf=2 +latency=400"
run tb_idx_train 6 +jobs=40
run tb_idx_train 7 +jobs=40

if [ "$failed" -eq 0 ]; then
  echo "PASS: idx_bwd unit tests"
else
  echo "FAIL: idx_bwd unit tests"
  exit 1
fi

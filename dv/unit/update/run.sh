#!/usr/bin/env bash
# Update unit test: SGD and Adagrad over the pooling modes against a reference written in the testbench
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
  cmd=${SIM_CMD//\{files\}/dv/unit/update/update.f}
  cmd=${cmd//\{top\}/tb_update}
  cmd=${cmd//\{defines\}/$*}
  cmd=${cmd//\{plusargs\}/}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "update: seed $seed $*"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^\[|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "update: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

run 1
run 2 -G Pool=1
run 3 -G Pool=2 -G Dim=40
run 4 -G Dim=200 -G Latency=300
run 5 -G Adagrad=1
run 6 -G Adagrad=1 -G Pool=1
run 7 -G Adagrad=1 -G Pool=2
run 8 -G Bf16=1
run 9 -G Bf16=1 -G Adagrad=1 -G Dim=40
run 10 -G Perf=1 -G Latency=400
run 11 -G Dim=40 -G Skew=1
run 12 -G Bf16=1 -G Dim=200 -G Skew=3

if [ "$failed" -eq 0 ]; then
  echo "PASS: update unit tests"
else
  echo "FAIL: update unit tests"
  exit 1
fi

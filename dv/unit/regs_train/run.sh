#!/usr/bin/env bash
# Register block test of the training variant: job barrier, backward descriptor check, BUILD1,
# cache registers and the invalidate before start, on a build with the cache and one without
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
  local seed=$1 plusargs=$2 defines=${3:-} log cmd
  log=$(mktemp)
  cmd=${SIM_CMD//\{files\}/dv/unit/regs_train/regs_train.f}
  cmd=${cmd//\{top\}/tb_regs_train}
  cmd=${cmd//\{defines\}/$defines}
  cmd=${cmd//\{plusargs\}/$plusargs}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "regs_train: seed $seed $plusargs $defines"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^cache registers|^[0-9]+ records|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "regs_train: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

run 1 "+jobs=58"
run 2 "+jobs=58"
run 3 "+jobs=58"
run 4 "+jobs=40" "+define+TB_CFG=CfgTrainingSmallest"

if [ "$failed" -eq 0 ]; then
  echo "PASS: regs_train unit tests"
else
  echo "FAIL: regs_train unit tests"
  exit 1
fi

#!/usr/bin/env bash
# Write port unit test: random rows and update writes with snoop acknowledges, then the W
# channel rate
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
  local seed=$1 defines=${2:-} log cmd
  log=$(mktemp)
  cmd=${SIM_CMD//\{files\}/dv/unit/out_axi/out_axi.f}
  cmd=${cmd//\{top\}/tb_out_axi}
  cmd=${cmd//\{defines\}/$defines}
  cmd=${cmd//\{plusargs\}/+rounds=40}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  echo "out_axi: seed $seed $defines"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^random|^rate|^stop|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "out_axi: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

# Four caches acknowledging at random, one cache, and a build without the cache
run 1
run 2
run 3
run 4 "+define+TB_CFG=CfgTrainingReduced"
run 5 "+define+TB_CFG=CfgTrainingSmallest"

if [ "$failed" -eq 0 ]; then
  echo "PASS: write port unit tests"
else
  echo "FAIL: write port unit tests"
  exit 1
fi

#!/usr/bin/env bash
# Backward index stream unit test: random jobs on several seeds, then the position rate
set -u
cd "$(dirname "$0")/../../.."

# Take the simulator command from the environment or from the tool settings
SIM_CMD=${CUR_SIM:-$(sed -n 's/^SIM_CMD *?= *//p' tools/tools.mk)}
if [ -z "$SIM_CMD" ]; then
  echo "FAIL: no simulator command"
  exit 1
fi

failed=0
run() {
  local seed=$1 plusargs=$2 log cmd
  log=$(mktemp)
  cmd=${SIM_CMD//\{files\}/dv/unit/idx_bwd/idx_bwd.f}
  cmd=${cmd//\{top\}/tb_idx_bwd}
  cmd=${cmd//\{defines\}/}
  cmd=${cmd//\{plusargs\}/$plusargs}
  cmd=${cmd//\{seed\}/$seed}
  echo "idx_bwd: seed $seed $plusargs"
  if timeout 300 $cmd >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    grep -E "^positions|^PASS" "$log"
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "idx_bwd: seed $seed failed"
    failed=1
  fi
  rm -f "$log"
}

run 1 +jobs=40
run 2 +jobs=40
run 3 +jobs=40
run 4 +perf=1
run 5 +perf=2

if [ "$failed" -eq 0 ]; then
  echo "PASS: idx_bwd unit tests"
else
  echo "FAIL: idx_bwd unit tests"
  exit 1
fi

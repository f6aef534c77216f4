#!/usr/bin/env bash
# Gradient buffer and row path unit tests: random scenarios, then full-rate runs
set -u -o pipefail
cd "$(dirname "$0")/../../.."

OUT=build/update-data
PY=build/venv/bin/python
mkdir -p "$OUT"

# Simulator command template, from the environment or the flow's make include
SIM=${CUR_SIM:-$(sed -n 's/^SIM_CMD *?= *//p' tools/tools.mk)}
if [ -z "$SIM" ]; then
  echo "FAIL: no simulator command template"
  exit 1
fi

# Keep compiled images between runs, and stop a hung simulator at a generous limit
CACHE=${CUR_SIM_CACHE:-build/dv/cache}
LIMIT=${CUR_WALL_LIMIT:-1800}
mkdir -p "$CACHE"

# Python environment for the model, with the versions that the Makefile pins
if ! "$PY" -c "import numpy, ml_dtypes" >/dev/null 2>&1; then
  PKGS=$(sed -n 's/^PY_PKGS *:= *//p' Makefile)
  echo "update_data: installing $PKGS into build/venv"
  if ! { python3 -m venv build/venv && "$PY" -m pip install --quiet $PKGS; }; then
    echo "FAIL: Python environment could not be installed"
    exit 1
  fi
fi

failed=0
run() {
  local name=$1 seed=$2 gen=$3 plusargs=$4 dir log cmd
  dir="$OUT/$name"
  log="$dir/sim.log"
  mkdir -p "$dir"
  echo "update_data: $name"
  if ! "$PY" dv/unit/update_data/gen_update.py --seed "$seed" --out "$dir" $gen |
    sed 's/^/  /'; then
    echo "update_data: $name model failed"
    failed=1
    return
  fi
  cmd=${SIM//\{files\}/dv/unit/update_data/update_data.f}
  cmd=${cmd//\{top\}/tb_update_data}
  cmd=${cmd//\{defines\}/}
  cmd=${cmd//\{plusargs\}/+dir=$dir $plusargs}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  cmd=${cmd//\{workdir\}/$dir}
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^PASS$" "$log"; then
    grep -E "^(scenario|rate|G lines|loads)" "$log" | sed 's/^/  /'
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "update_data: $name failed"
    failed=1
  fi
}

# Random scenarios: every alignment, rows across 4 KB, FP32 and BF16, read errors, backpressure
run random1 1 "" ""
run random2 2 "" ""
run random3 3 "" "+gap=10 +stall=60"
run random4 4 "" "+gap=60 +stall=10"
run random5 5 "--dims 1,2,15,16,17,31,33,1023" "+gap=20 +stall=40"
run slots 8 "--dims 1,2,3,16,17,1,5,9 --loads 160 --rows 320" "+gap=10 +stall=50"

# Full rate: no gaps and no backpressure, with the ordered sum reading beside the rows
FULL="+gap=0 +stall=0 +latency=8 +min_rate=95"
run rate1024 6 "--mode rate --dims 1024 --loads 4 --rows 64" "$FULL"
run rate16 7 "--mode rate --dims 16 --loads 8 --rows 400" "$FULL"

if [ "$failed" -eq 0 ]; then
  echo "PASS: update_data unit tests"
else
  echo "FAIL: update_data unit tests"
  exit 1
fi

#!/usr/bin/env bash
# Update unit arithmetic tests: divider, square root, rate chain and ordered sum
set -u -o pipefail
cd "$(dirname "$0")/../../.."

OUT=build/arith/update_arith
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

# Python environment for the vector generator
if ! "$PY" -c "import softfloatpy" >/dev/null 2>&1; then
  echo "update_arith: installing the Python environment"
  if ! make --no-print-directory "$PY" >/dev/null; then
    echo "FAIL: Python environment could not be installed"
    exit 1
  fi
fi

failed=0
run() {
  local top=$1 seed=$2 vectors=$3 log cmd
  log="$OUT/${top}_s${seed}.log"
  cmd=${SIM//\{files\}/dv/unit/update_arith/update_arith.f}
  cmd=${cmd//\{top\}/$top}
  cmd=${cmd//\{defines\}/}
  cmd=${cmd//\{plusargs\}/+vectors=$vectors}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  cmd=${cmd//\{workdir\}/$OUT}
  echo "update_arith: $top, seed $seed"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q ": PASS$" "$log"; then
    grep -E "^(div|sqrt|rate|sum)" "$log" | grep -vE "PASS|batch" | sed 's/^/  /'
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "update_arith: $top, seed $seed failed"
    failed=1
  fi
}

for seed in 1 2; do
  echo "update_arith: generating vectors, seed $seed"
  if ! "$PY" dv/unit/update_arith/gen_vectors.py --out "$OUT/v$seed" --seed "$seed" |
    sed 's/^/  /'; then
    echo "FAIL: vector generation"
    exit 1
  fi
  run tb_div_sqrt "$seed" "$OUT/v$seed"
  run tb_rate "$seed" "$OUT/v$seed"
  run tb_sum "$seed" "$OUT/v$seed"
done

if [ "$failed" -eq 0 ]; then
  echo "PASS: update unit arithmetic tests"
else
  echo "FAIL: update unit arithmetic tests"
  exit 1
fi

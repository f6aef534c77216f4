#!/usr/bin/env bash
# Ordered sum replay under a cycle bound, on vectors of its own seeds
set -u -o pipefail
cd "$(dirname "$0")/../../.."

OUT=build/update-sum
PY=build/venv/bin/python
mkdir -p "$OUT"

# Take the simulator command from the environment or from the tool settings
SIM=${CUR_SIM:-$(sed -n 's/^SIM_CMD *?= *//p' tools/tools.mk)}
if [ -z "$SIM" ]; then
  echo "FAIL: no simulator command template"
  exit 1
fi

# Keep compiled images between runs, and stop a hung simulator at a generous limit
CACHE=${CUR_SIM_CACHE:-build/dv/cache}
LIMIT=${CUR_WALL_LIMIT:-1800}
mkdir -p "$CACHE"

# Check the Python environment of the vector generator
if ! "$PY" -c "import softfloatpy" >/dev/null 2>&1; then
  echo "update_sum: installing the Python environment"
  if ! make --no-print-directory "$PY" >/dev/null; then
    echo "FAIL: Python environment could not be installed"
    exit 1
  fi
fi

failed=0
for seed in 3 4; do
  # Generate the sum vectors, with few of the other units' vectors
  echo "update_sum: generating vectors, seed $seed"
  if ! "$PY" dv/unit/update_arith/gen_vectors.py --out "$OUT/v$seed" --seed "$seed" --count 16 |
    sed 's/^/  /'; then
    echo "FAIL: vector generation"
    exit 1
  fi

  # Replay them under the bound
  log="$OUT/sum_bound_s$seed.log"
  cmd=${SIM//\{files\}/dv/unit/update_sum/update_sum.f}
  cmd=${cmd//\{top\}/tb_sum_bound}
  cmd=${cmd//\{defines\}/}
  cmd=${cmd//\{plusargs\}/+vectors=$OUT/v$seed}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  cmd=${cmd//\{workdir\}/$OUT}
  echo "update_sum: replay, seed $seed"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q "^sum: PASS$" "$log"; then
    grep -E "^sum(_bound)?: [0-9]+ (cycles|requests)" "$log" | sed 's/^/  /'
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "update_sum: seed $seed failed"
    failed=1
  fi
done

if [ "$failed" -eq 0 ]; then
  echo "PASS: ordered sum under a cycle bound"
else
  echo "FAIL: ordered sum under a cycle bound"
  exit 1
fi

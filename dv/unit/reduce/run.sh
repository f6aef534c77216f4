#!/usr/bin/env bash
# Reducer unit tests: arithmetic vectors, reducer and unpack at three lane counts
set -u
cd "$(dirname "$0")/../../.."

OUT=build/arith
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
if ! "$PY" -c "import softfloatpy, numpy, ml_dtypes" >/dev/null 2>&1; then
  echo "reduce: installing softfloatpy, numpy and ml-dtypes into build/venv"
  if ! { python3 -m venv build/venv && "$PY" -m pip install --quiet softfloatpy numpy ml-dtypes; }; then
    echo "FAIL: Python environment could not be installed"
    exit 1
  fi
fi

echo "reduce: generating FP32 vectors and the FP8 table"
if ! "$PY" dv/unit/reduce/gen_vectors.py --out "$OUT/fp_vectors.txt" --seeds 1,2,3 \
  --fp8-out "$OUT/fp8_vectors.txt"; then
  echo "FAIL: vector generation"
  exit 1
fi

failed=0
run() {
  local list=$1 top=$2 lanes=$3 seed=$4 log cmd
  log="$OUT/${top}_l${lanes}_s${seed}.log"
  cmd=${SIM//\{files\}/$list}
  cmd=${cmd//\{top\}/$top}
  cmd=${cmd//\{defines\}/-G Lanes=$lanes}
  cmd=${cmd//\{plusargs\}/+vectors=$OUT/fp_vectors.txt +fp8=$OUT/fp8_vectors.txt +seed=$seed}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{cache\}/$CACHE}
  cmd=${cmd//\{workdir\}/$OUT}
  echo "reduce: $top, $lanes lanes, seed $seed"
  if timeout "$LIMIT" $cmd >"$log" 2>&1 && grep -q ": PASS$" "$log"; then
    grep -E "^(fp|steady|full rate|interlock|max|mixed|int|reset|after|rate)" "$log" | sed 's/^/  /'
  else
    grep -vE "^ +Time:" "$log" | tail -20
    echo "reduce: $top, $lanes lanes, seed $seed failed"
    failed=1
  fi
}

run dv/unit/reduce/reduce.f tb_reduce 16 1
run dv/unit/reduce/reduce.f tb_reduce 16 2
run dv/unit/reduce/reduce.f tb_reduce 8 3
run dv/unit/reduce/reduce.f tb_reduce 32 4
run dv/unit/reduce/unpack.f tb_unpack 16 1
run dv/unit/reduce/unpack.f tb_unpack 8 2
run dv/unit/reduce/unpack.f tb_unpack 32 3

if [ "$failed" -eq 0 ]; then
  echo "PASS: reduce unit tests"
else
  echo "FAIL: reduce unit tests"
  exit 1
fi

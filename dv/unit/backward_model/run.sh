#!/usr/bin/env bash
# Backward model against a scalar SoftFloat loop
set -u
cd "$(dirname "$0")/../../model"

PY=${PY:-../../build/venv/bin/python}
if [ ! -x "$PY" ]; then
  echo "FAIL: no Python environment at $PY"
  exit 1
fi

if "$PY" -W ignore::RuntimeWarning test_bwd_model.py; then
  echo "PASS: backward model checks"
else
  echo "FAIL: backward model checks"
  exit 1
fi

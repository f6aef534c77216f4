#!/usr/bin/env bash
# Murphi model checks
set -u

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
build="${root}/build/model"
limit=300

# Install the model checker if missing
if ! command -v rumur >/dev/null 2>&1; then
  echo "model: installing rumur"
  if ! { apt-get update && apt-get install -y rumur; } >/dev/null; then
    echo "model: FAIL cannot install rumur"
    exit 1
  fi
fi

mkdir -p "${build}"
failed=0
passed=0

for source in "${root}"/model/*.m; do
  name="$(basename "${source}" .m)"
  log="${build}/${name}.log"
  echo "model ${name}: generating verifier"
  if ! rumur --deadlock-detection stuck --colour off \
      --output "${build}/${name}.c" "${source}" >"${log}" 2>&1; then
    echo "model ${name}: FAIL rumur rejected the model (see ${log})"
    failed=$((failed + 1))
    continue
  fi

  echo "model ${name}: compiling"
  if ! cc -O2 -mcx16 -o "${build}/${name}" "${build}/${name}.c" -lpthread \
      >>"${log}" 2>&1; then
    echo "model ${name}: FAIL verifier did not compile (see ${log})"
    failed=$((failed + 1))
    continue
  fi

  echo "model ${name}: checking, limit ${limit} s"
  start=${SECONDS}
  timeout "${limit}" "${build}/${name}" >"${log}" 2>&1
  status=$?
  elapsed=$((SECONDS - start))
  explored="$(grep -E 'states, [0-9]+ rules fired' "${log}" | tail -n 1 | sed 's/^[[:space:]]*//')"

  if [ "${status}" -eq 124 ]; then
    echo "model ${name}: FAIL timed out after ${limit} s"
    failed=$((failed + 1))
  elif [ "${status}" -ne 0 ] || ! grep -q 'No error found' "${log}"; then
    echo "model ${name}: FAIL after ${elapsed} s (${explored:-no summary})"
    grep -A 2 -E 'error trace for|property .* violated' "${log}" | head -n 6
    echo "model ${name}: trace in ${log}"
    failed=$((failed + 1))
  else
    echo "model ${name}: pass in ${elapsed} s (${explored})"
    passed=$((passed + 1))
  fi
done

echo "model: ${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]

#!/usr/bin/env bash
# Run each mutant of the table on a copy of the tree against its test; a mutant is killed when the test fails
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
units=${MUTANT_UNITS:-all}
limit=${MUTANT_TIMEOUT:-900}
root=$PWD
work=$root/build/mutants
python=$root/build/venv/bin/python
mkdir -p "$work"

echo "mutants: deliberate test bugs, each applied to a copy of the RTL"
killed=0
survived=0
broken=0
while IFS=$'\t' read -r id unit file line kind operator old new test; do
  case $id in \#* | id) continue ;; esac
  if [ "$units" != all ] && ! grep -qw "$unit" <<< "$units"; then
    continue
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools syn Makefile "$copy"/

  # Apply the fault at its line, or where the old text moved to
  if ! OLD=$old NEW=$new LINE=$line "$python" - "$copy/$file" <<'PY'; then
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
old, new, line = os.environ["OLD"], os.environ["NEW"], int(os.environ["LINE"])
def squeeze(text):
    return " ".join(text.split())
spots = [i for i, text in enumerate(lines) if squeeze(text) == squeeze(old)]
if not spots:
    sys.exit(1)
spot = min(spots, key=lambda i: abs(i + 1 - line))
indent = lines[spot][: len(lines[spot]) - len(lines[spot].lstrip())]
lines[spot] = indent + new
open(path, "w").write("\n".join(lines))
PY
    echo "$id: line gone ($file:$line)"
    broken=$((broken + 1))
    continue
  fi

  # A mutant that does not build is no kill
  if ! (cd "$copy" && slang --quiet --top cur_build_default -f rtl/cur_sls_infer.f \
    syn/builds/cur_build_default.sv > "$copy/build.log" 2>&1); then
    echo "$id: does not build"
    broken=$((broken + 1))
    continue
  fi

  case $test in
    unit:*) cmd=(bash "dv/unit/${test#unit:}/run.sh") ;;
    *) cmd=("$python" dv/run_tests.py --only "$test" --build default) ;;
  esac
  echo "$id: $file:$line $operator against $test"
  (cd "$copy" && CUR_SIM="$(make -s -C "$root" print-sim)" timeout "$limit" "${cmd[@]}" > "$copy/test.log" 2>&1)
  status=$?
  if [ "$status" -eq 124 ]; then
    echo "$id: SURVIVED (wall-clock time-out, no kill)"
    survived=$((survived + 1))
  elif [ "$status" -ne 0 ]; then
    echo "$id: killed"
    killed=$((killed + 1))
  else
    echo "$id: SURVIVED"
    survived=$((survived + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken not built or line gone"
[ "$survived" -eq 0 ]

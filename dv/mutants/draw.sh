#!/usr/bin/env bash
# Draw mutant lines once with shuf and add them to the table; earlier rows are never redrawn
set -euo pipefail
cd "$(dirname "$0")/../.."

control=${1:-15}
data=${2:-15}
seed=${MUTANT_SEED:-curassow-sls}
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"

# List candidate lines, leaving out those already in the table
python3 dv/mutants/candidates.py > "$work/candidates.tsv"
if [ -f "$table" ]; then
  awk -F'\t' '!/^#/ && $1 != "id" {print $3 "\t" $4}' "$table" > "$work/taken.tsv"
else
  {
    echo "# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product, and run against its test."
    printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n'
  } > "$table"
  : > "$work/taken.tsv"
fi
awk -F'\t' 'FILENAME == ARGV[1] {taken[$1 "\t" $2] = 1; next} !(($2 "\t" $3) in taken)' \
  "$work/taken.tsv" "$work/candidates.tsv" > "$work/free.tsv"

# Draw each class with a fixed random source
for spec in "control:$control" "data:$data"; do
  next_id=$(($(awk -F'\t' '/^m[0-9]+\t/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}' "$table") + 1))
  class=${spec%%:*}
  count=${spec##*:}
  awk -F'\t' -v c="$class" '$4 == c' "$work/free.tsv" |
    shuf -n "$count" --random-source=<(yes "$seed-$class") |
    while IFS=$'\t' read -r unit file line kind operator old new; do
      case $unit in
        arith | reduce) test=unit:reduce ;;
        merge) test=unit:merge ;;
        regs) test=sum_two_rings ;;
        *) test=sum_random_a ;;
      esac
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
        "$next_id" "$unit" "$file" "$line" "$kind" "$operator" "$old" "$new" "$test" >> "$table"
      next_id=$((next_id + 1))
      echo "drew $file:$line ($kind, $operator)"
    done
done

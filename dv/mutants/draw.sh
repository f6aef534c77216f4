#!/usr/bin/env bash
# Draw mutant lines once with shuf and add them to the table; earlier rows are never redrawn
# MUTANT_DRAW_UNITS limits a draw to the named units, MUTANT_DRAW_FILES to paths matching an extended regex,
# and MUTANT_DRAW_SINCE to the lines that the working tree has changed or added since that revision
set -euo pipefail
cd "$(dirname "$0")/../.."

control=${1:-15}
data=${2:-15}
seed=${MUTANT_SEED:-curassow-sls}
units=${MUTANT_DRAW_UNITS:-all}
files=${MUTANT_DRAW_FILES:-.}
since=${MUTANT_DRAW_SINCE:-}
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}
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
  "$work/taken.tsv" "$work/candidates.tsv" |
  awk -F'\t' -v units=" $units " -v files="$files" \
    '(units == " all " || index(units, " " $1 " ")) && $2 ~ files' > "$work/free.tsv"

# Keep only the changed lines, from the new side of each hunk
if [ -n "$since" ]; then
  git diff -U0 "$since" -- rtl |
    awk '/^\+\+\+ b\// {file = substr($0, 7); next}
      /^@@/ {split($3, span, ","); first = substr(span[1], 2) + 0; count = (2 in span) ? span[2] + 0 : 1
        for (n = first; n < first + count; n++) print file "\t" n}' > "$work/changed.tsv"
  awk -F'\t' 'FILENAME == ARGV[1] {changed[$1 "\t" $2] = 1; next} ($2 "\t" $3) in changed' \
    "$work/changed.tsv" "$work/free.tsv" > "$work/free_changed.tsv"
  mv "$work/free_changed.tsv" "$work/free.tsv"
  echo "draw: lines changed since $since only"
fi
echo "draw: $(wc -l < "$work/free.tsv") free lines in units: $units"

# Draw each class with a fixed random source
for spec in "control:$control" "data:$data"; do
  next_id=$(($(awk -F'\t' '/^m[0-9]+\t/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}' "$table") + 1))
  class=${spec%%:*}
  count=${spec##*:}
  awk -F'\t' -v c="$class" '$4 == c' "$work/free.tsv" |
    shuf -n "$count" --random-source=<(yes "$seed-$class") |
    while IFS=$'\t' read -r unit file line kind operator old new; do
      # Pick the test by unit, and by file within the training units
      case $unit:$file in
        update:*/cur_fp_div.sv | update:*/cur_fp_sqrt.sv | update:*/cur_update_rate.sv | \
          update:*/cur_update_sum.sv | update:*/cur_update_delay.sv) test=unit:update_arith ;;
        update:*/cur_update_grad.sv | update:*/cur_update_row*.sv | update:*/cur_update_align.sv | \
          update:*/cur_update_queue.sv | update:*/cur_update_lanes.sv) test=unit:update_data ;;
        update:*/cur_update_hazard.sv) test=unit:hazard ;;
        update:*) test=unit:update ;;
        idx:*/cur_idx_bwd.sv) test=unit:idx_bwd ;;
        out:*/cur_out_axi*.sv)
          if [ "$kind" = data ]; then test=train_formats@train; else test=train_write_backpressure@train; fi ;;
        arith:* | reduce:*) test=unit:reduce ;;
        merge:*) test=unit:merge ;;
        cache:*) test=unit:cache ;;
        regs:*) test=sum_two_rings ;;
        *) test=sum_random_a ;;
      esac
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
        "$next_id" "$unit" "$file" "$line" "$kind" "$operator" "$old" "$new" "$test" >> "$table"
      next_id=$((next_id + 1))
      echo "drew $file:$line ($kind, $operator)"
    done
done

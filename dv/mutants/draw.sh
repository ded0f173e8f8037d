#!/bin/bash
# Mutant draw: draw.sh [COUNT]
set -eu

repo=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
work=$repo/build/mutants/draw
count=${1:-30}
seed=${MUTANT_SEED:-cartmel-ha}
units="ingress tracker snoop_filter snoop_engine mem_if data_buffer region_ctrl"

# Test that should catch a fault in each unit, and in a few files of their own
declare -A unit_test=(
  [ingress]=mixed_random_all_regions
  [tracker]=mixed_random
  [snoop_filter]=filter_overflow
  [snoop_engine]=hot_lines
  [mem_if]=mixed_random
  [data_buffer]=mixed_random
  [region_ctrl]=quiesce_reenable
)
declare -A file_test=(
  [rtl/region_ctrl/cha_regs.sv]=errors
  [rtl/region_ctrl/cha_error_log.sv]=errors
)

mkdir -p "$work"
cd "$repo"

# Start the table with its header once
if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row plants one fault in a copy of rtl/ (dv/mutants/run.sh);"
    echo "# none of them is ever applied to rtl/ itself. Drawn by dv/mutants/draw.sh, rows only added."
    printf "id\tfile\tline\told\tnew\toperator\tclass\ttest\tseed\n"
  } > "$table"
fi
next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' "$table" | sort -u | wc -l)

# List every line an operator applies to
echo "draw: listing candidate lines"
for unit in $units; do
  python3 dv/mutants/operators.py candidates rtl/"$unit"/*.sv
done > "$work/candidates.tsv"
echo "draw: $(wc -l < "$work/candidates.tsv") candidate lines"

# Fixed random source for shuf, so a draw can be repeated
random_source() {
  yes "$seed$1"
}

draw_class() {
  local class=$1 wanted=$2 taken=0 round=1
  for unit in $units; do
    awk -F'\t' -v class="$class" -v path="rtl/$unit/" \
      '$3 == class && index($1, path) == 1' "$work/candidates.tsv" \
      | shuf --random-source=<(random_source "$class$unit") > "$work/$class.$unit"
  done
  while [ "$taken" -lt "$wanted" ]; do
    local progress=0
    for unit in $units; do
      [ "$taken" -lt "$wanted" ] || break
      local row
      row=$(sed -n "${round}p" "$work/$class.$unit")
      [ -n "$row" ] || continue
      progress=1
      local file line
      file=$(cut -f1 <<< "$row")
      line=$(cut -f2 <<< "$row")
      # Skip a line that an earlier draw already took
      if awk -F'\t' -v f="$file" -v l="$line" '$2 == f && $3 == l { found = 1 } END { exit !found }' \
        "$table"; then
        continue
      fi
      echo "$row"
      taken=$((taken + 1))
    done
    [ "$progress" -eq 1 ] || break
    round=$((round + 1))
  done
}

# Draw half from control logic and half from the rest, round-robin over the units, and
# only ever append to the table
control=$((count / 2))
{
  draw_class control "$control"
  draw_class data $((count - control))
} > "$work/drawn.tsv"

# Pick each line's fault from its operators and append the rows
while IFS=$'\t' read -r file line class operators text; do
  operator=$(tr ',' '\n' <<< "$operators" | shuf -n 1 --random-source=<(random_source "$file$line"))
  new=$(python3 dv/mutants/operators.py apply "$operator" <<< "$text")
  unit=$(cut -d/ -f2 <<< "$file")
  test=${file_test[$file]:-${unit_test[$unit]}}
  test_seed=$(awk -v t="$test" '$1 == t { print $2; exit }' dv/tests/tests.list)
  next_id=$((next_id + 1))
  id=$(printf "M%02d" "$next_id")
  printf "%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n" \
    "$id" "$file" "$line" "$text" "$new" "$operator" "$class" "$test" "${test_seed:-1}" >> "$table"
  echo "draw: $id $file:$line $class $operator -> $test"
done < "$work/drawn.tsv"

echo "draw: table has $next_id rows"

#!/bin/bash
# Mutant draw: draw.sh [COUNT] [CONTROL]
set -eu

repo=$(cd "$(dirname "$0")/../.." && pwd)
count=${1:-30}
control=${2:-$((count / 2))}
seed=${MUTANT_SEED:-cartmel-ha}

# Pick the set: the home's units are its RTL folders, the region cache's are listed with their
# files and tests in rc_units.tsv
mutant_set=${MUTANT_SET:-home}
case $mutant_set in
  home)
    table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
    work=$repo/build/mutants/draw
    prefix=M
    test_list=dv/tests/tests.list
    retired=$(dirname "$table")/retired.tsv
    units="ingress tracker snoop_filter snoop_engine mem_if data_buffer region_ctrl"
    ;;
  rc)
    table=${MUTANT_TABLE:-$repo/dv/mutants/rc_mutants.tsv}
    work=$repo/build/mutants/draw_rc
    prefix=RC
    test_list=dv/tests/rc_tests.list
    retired=$(dirname "$table")/rc_retired.tsv
    survivors=rc_survivors.tsv
    unit_list=$repo/dv/mutants/rc_units.tsv
    units=$(awk -F'\t' '!/^#/ && $1 != "unit" && !seen[$1]++ { print $1 }' "$unit_list")
    ;;
  *)
    echo "draw: unknown set $mutant_set"
    exit 1
    ;;
esac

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
declare -A unit_files=()
declare -A file_unit=()
if [ "$mutant_set" = rc ]; then
  while IFS=$'\t' read -r unit file test; do
    unit_files[$unit]="${unit_files[$unit]:-} $file"
    file_unit[$file]=$unit
    file_test[$file]=$test
  done < <(awk -F'\t' '!/^#/ && $1 != "unit"' "$unit_list")
else
  for unit in $units; do
    unit_files[$unit]=$(echo rtl/"$unit"/*.sv)
  done
fi

mkdir -p "$work"
cd "$repo"

# Start the table with its header once
if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row plants one fault in a copy of rtl/ (dv/mutants/run.sh);"
    echo "# none of them is ever applied to rtl/ itself. Drawn by dv/mutants/draw.sh, rows only added."
    if [ "$mutant_set" != home ]; then
      echo "# Drawn with MUTANT_SET=$mutant_set. The test column names the test expected to catch the fault at"
      echo "# the draw. A row added later with the id of an earlier row plants the same fault and names"
      echo "# another test for it. The runner counts each id once, as killed if any of its rows kills it."
      echo "# Faults that survive are recorded with their outcome in $survivors."
      echo "# A row leaves only when its line is gone from the RTL or its fault does not build. It then"
      echo "# moves to $(basename "$retired") with its reason."
    fi
    printf "id\tfile\tline\told\tnew\toperator\tclass\ttest\tseed\n"
  } > "$table"
fi
next_id=$(cat "$table" "$retired" 2> /dev/null \
  | awk -F'\t' -v prefix="$prefix" '$1 ~ "^" prefix "[0-9]+$" { n = substr($1, length(prefix) + 1) + 0; if (n > top) top = n } END { print top + 0 }')

# List every line an operator applies to
echo "draw: listing candidate lines"
for unit in $units; do
  # shellcheck disable=SC2086
  python3 dv/mutants/operators.py candidates ${unit_files[$unit]} > "$work/candidates.$unit.tsv"
  cat "$work/candidates.$unit.tsv"
done > "$work/candidates.tsv"
echo "draw: $(wc -l < "$work/candidates.tsv") candidate lines"

# Rows whose lines count as taken
taken_rows=("$table")
[ "$mutant_set" != home ] && [ -f "$retired" ] && taken_rows+=("$retired")

# Fixed random source for shuf, so a draw can be repeated
random_source() {
  yes "$seed$1"
}

draw_class() {
  local class=$1 wanted=$2 taken=0 round=1
  for unit in $units; do
    awk -F'\t' -v class="$class" '$3 == class' "$work/candidates.$unit.tsv" \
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
      # Skip a line that an earlier draw already took, also where edits have moved it since.
      # Outside the home the retired rows count as taken, so that a fault that does not build
      # is not drawn again.
      local text
      text=$(cut -f5 <<< "$row")
      if awk -F'\t' -v f="$file" -v l="$line" -v t="$text" \
        '$2 == f && ($3 == l || $4 == t) { found = 1 } END { exit !found }' "${taken_rows[@]}"; then
        continue
      fi
      echo "$row"
      taken=$((taken + 1))
    done
    [ "$progress" -eq 1 ] || break
    round=$((round + 1))
  done
}

# Draw half from control logic and half from the rest unless told otherwise, round-robin
# over the units, and only ever append to the table
{
  draw_class control "$control"
  draw_class data $((count - control))
} > "$work/drawn.tsv"

# Pick each line's fault from its operators and append the rows
while IFS=$'\t' read -r file line class operators text; do
  operator=$(tr ',' '\n' <<< "$operators" | shuf -n 1 --random-source=<(random_source "$file$line"))
  new=$(python3 dv/mutants/operators.py apply "$operator" <<< "$text")
  unit=${file_unit[$file]:-$(cut -d/ -f2 <<< "$file")}
  test=${file_test[$file]:-${unit_test[$unit]}}
  test_seed=$(awk -v t="$test" '$1 == t { print $2; exit }' "$test_list")
  next_id=$((next_id + 1))
  id=$(printf "%s%02d" "$prefix" "$next_id")
  printf "%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n" \
    "$id" "$file" "$line" "$text" "$new" "$operator" "$class" "$test" "${test_seed:-1}" >> "$table"
  echo "draw: $id $file:$line $class $operator -> $test"
done < "$work/drawn.tsv"

echo "draw: the last id is now $prefix$next_id"

#!/bin/bash
# Mutant runner: run.sh [WORK_DIR] [ID...]
set -u

repo=$(cd "$(dirname "$0")/../.." && pwd)
work=${1:-$repo/build/mutants}

# Pick the set: the home's table runs on its own top and testbench, the region cache's on its
# own. MUTANT_UNITS keeps only the rows of the units named, which rc_units.tsv lists for the
# region cache and which are the RTL folders for the home.
mutant_set=${MUTANT_SET:-home}
case $mutant_set in
  home)
    table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
    survivors=${MUTANT_SURVIVORS:-$repo/dv/mutants/survivors.tsv}
    prefix=M
    sim_target=sim
    top=cha_top
    unit_list=""
    ;;
  rc)
    table=${MUTANT_TABLE:-$repo/dv/mutants/rc_mutants.tsv}
    survivors=${MUTANT_SURVIVORS:-$repo/dv/mutants/rc_survivors.tsv}
    prefix=RC
    sim_target=rc-sim
    top=cha_rc_top
    unit_list=$repo/dv/mutants/rc_units.tsv
    ;;
  *)
    echo "mutants: unknown set $mutant_set"
    exit 1
    ;;
esac
units=${MUTANT_UNITS:-}
shift || true
limit=${MUTANT_TIME_LIMIT:-1200}
jobs=${MUTANT_JOBS:-$(nproc)}
mkdir -p "$work"

if [ ! -f "$table" ]; then
  echo "mutants: no table at $table"
  exit 1
fi

# Run one test on one copy of rtl/ and print its verdict word. A failed test kills the
# mutant, the testbench watchdog included; a build error or a wall-clock time-out does not.
# A testbench that prints no start line has started once its log holds the first line of the
# log of its run without a fault (MARKER).
run_test() {
  local test=$1 seed=$2 rtl=$3 dir=$4 marker=${5:-}
  local target=("$sim_target" TEST="$test")
  case "$test" in
    unit:*) test=${test#unit:}; target=(unit UNIT="$test") ;;
  esac
  timeout "$limit" make -s -C "$repo" "${target[@]}" SEED="$seed" RTL_DIR="$rtl" \
    BUILD="$dir/build" > "$dir/sim.log" 2>&1
  local code=$?
  if [ "$code" -eq 124 ]; then
    echo "time-out"
  elif ! grep -qE "^TEST $test (starting|PASSED|FAILED|seed [0-9]+: starting)" "$dir/sim.log" \
    && ! { [ -s "$marker" ] && grep -qxF -f "$marker" "$dir/sim.log"; }; then
    echo "build-error"
  elif [ "$code" -eq 0 ] && grep -q "^TEST $test PASSED" "$dir/sim.log"; then
    echo "passed"
  else
    echo "failed"
  fi
}

# Plant one fault in a copy of rtl/ and run its test
run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 operator=$6 class=$7 test=$8 seed=$9
  local copy=$work/$id start verdict
  start=$(date +%s)
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$repo/rtl" "$copy/rtl"
  # Follow a line that edits above it have moved: where its text now stands more than once,
  # take the place nearest the recorded line
  if [ -f "$copy/$file" ] && [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    local found
    found=$(OLD_TEXT=$old python3 -c 'import os, sys
lines = open(sys.argv[1]).read().split("\n")
hits = [n + 1 for n, text in enumerate(lines) if text == os.environ["OLD_TEXT"]]
print(min(hits, key=lambda n: abs(n - int(sys.argv[2]))) if hits else "")' "$copy/$file" "$line")
    [ -n "$found" ] && line=$found
  fi
  # Follow a line that a split moved to another file of the same folder, if the text is
  # there exactly once among those files
  if [ ! -f "$copy/$file" ] || [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    local moved
    moved=$(OLD_TEXT=$old python3 -c 'import os, sys
copy, file = sys.argv[1], sys.argv[2]
folder = os.path.dirname(file)
hits = []
for name in sorted(os.listdir(os.path.join(copy, folder))):
    other = os.path.join(folder, name)
    if other == file or not os.path.isfile(os.path.join(copy, other)):
        continue
    lines = open(os.path.join(copy, other)).read().split("\n")
    hits += [(other, n + 1) for n, text in enumerate(lines) if text == os.environ["OLD_TEXT"]]
print("%s %d" % hits[0] if len(hits) == 1 else "")' "$copy" "$file")
    if [ -n "$moved" ]; then
      echo "$id: line moved to ${moved% *} line ${moved#* }"
      file=${moved% *}
      line=${moved#* }
    fi
  fi
  if [ ! -f "$copy/$file" ] || [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    verdict="line-gone"
  else
    OLD_TEXT=$old NEW_TEXT=$new python3 - "$copy/$file" "$line" << 'EOF'
import os
import sys
path, number = sys.argv[1], int(sys.argv[2])
with open(path) as handle:
    lines = handle.read().split("\n")
assert lines[number - 1] == os.environ["OLD_TEXT"]
lines[number - 1] = os.environ["NEW_TEXT"]
with open(path, "w") as handle:
    handle.write("\n".join(lines))
EOF
    sed "s#^rtl/#$copy/rtl/#" "$repo/rtl/$top.f" > "$copy/rtl.f"
    if ! slang -q -f "$copy/rtl.f" --top "$top" > "$copy/build.log" 2>&1; then
      verdict="build-error"
    else
      local marker=""
      [ "$mutant_set" = home ] || marker=$work/baseline_${test#unit:}_$seed/first_line
      verdict=$(run_test "$test" "$seed" "$copy/rtl" "$copy" "$marker")
      case $verdict in
        failed) verdict="killed" ;;
        passed) verdict="survived" ;;
      esac
    fi
  fi
  echo "$id $verdict $test $seed $(($(date +%s) - start)) $class $operator $file:$line" \
    | tee "$copy.result"
}
export -f run_test run_mutant
export repo work limit mutant_set sim_target top

# Main body, read whole before it runs
main() {
  # Select the rows to run. A fault keeps its id on the rows added for it later, and each row is
  # run under a label of its own (M06, M06+1, ...)
  selected=$work/selected.tsv
  awk -F'\t' -v OFS='\t' -v prefix="$prefix" \
    '$1 ~ "^" prefix "[0-9]+$" { n = seen[$1]++; $1 = n ? $1 "+" n : $1; print }' \
    "$table" | while IFS=$'\t' read -r label rest; do
    if [ "$#" -eq 0 ] || printf '%s\n' "$@" | grep -qx "${label%+*}"; then
      printf '%s\t%s\n' "$label" "$rest"
    fi
  done > "$selected"
  echo "mutants: $(basename "$table"), $(wc -l < "$selected") rows of" \
    "$(cut -f1 "$selected" | sed 's/+.*//' | sort -u | wc -l) faults selected"
  if [ -n "$units" ]; then
    while IFS=$'\t' read -r label file rest; do
      if [ -n "$unit_list" ]; then
        unit=$(awk -F'\t' -v file="$file" '$2 == file { print $1; exit }' "$unit_list")
      else
        unit=$(cut -d/ -f2 <<< "$file")
      fi
      case " $units " in
        *" $unit "*) printf '%s\t%s\t%s\n' "$label" "$file" "$rest" ;;
      esac
    done < "$selected" > "$selected.units"
    mv "$selected.units" "$selected"
    echo "mutants: $(wc -l < "$selected") rows of the units $units"
  fi

  # Check that every test they name passes without a fault
  baseline_failed=""
  for pair in $(awk -F'\t' '{ print $8 "@" $9 }' "$selected" | sort -u); do
    test=${pair%%@*}
    seed=${pair##*@}
    dir=$work/baseline_${test#unit:}_$seed
    rm -rf "$dir"
    mkdir -p "$dir"
    verdict=$(run_test "$test" "$seed" "$repo/rtl" "$dir")
    head -n 1 "$dir/sim.log" > "$dir/first_line"
    echo "mutants: baseline $test seed $seed $verdict"
    [ "$verdict" = "passed" ] || baseline_failed="$baseline_failed $test:$seed"
  done

  # Run the rows, several at once
  total_start=$(date +%s)
  rm -f "$work"/"$prefix"*.result
  while IFS=$'\t' read -r id file line old new operator class test seed; do
    case " $baseline_failed " in
      *" $test:$seed "*)
        mkdir -p "$work/$id"
        echo "$id baseline-fails $test $seed 0 $class $operator $file:$line" | tee "$work/$id.result"
        continue
        ;;
    esac
    printf '%s\0' "$id" "$file" "$line" "$old" "$new" "$operator" "$class" "$test" "$seed"
  done < "$selected" | xargs -0 -n 9 -P "$jobs" bash -c 'run_mutant "$@"' run_mutant

  # Summary, one verdict a fault: killed if any of its rows kills it, else survived if any row
  # ran to the end, else the first row's verdict
  rows=$(cat "$work"/"$prefix"*.result 2> /dev/null)
  results=$(awk '{
      id = $1; sub(/\+.*/, "", id)
      if (!(id in verdict)) { order[++n] = id; verdict[id] = $2; line[id] = $0 }
      if ($2 == "killed" || ($2 == "survived" && verdict[id] != "killed")) { verdict[id] = $2; line[id] = $0 }
    } END { for (i = 1; i <= n; i++) { $0 = line[order[i]]; $1 = order[i]; print } }' <<< "$rows")
  count() {
    grep -c " $1 " <<< "$results" || true
  }
  killed=$(count killed)
  survived=$(count survived)
  broken=$(count build-error)
  timed_out=$(count time-out)
  gone=$(count line-gone)
  baseline=$(count baseline-fails)
  echo "mutants: $killed killed, $survived survived, $broken build errors, $timed_out time-outs," \
    "$gone lines gone, $baseline with a failing baseline test, $(($(date +%s) - total_start)) s"

  # A survivor recorded as proved, waived or a known issue does not fail the run; any other fault
  # that is not killed does
  known=0
  proved=0
  waived=0
  for id in $(awk '$2 == "survived" { print $1 }' <<< "$results"); do
    outcome=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$survivors")
    case $outcome in
      proved)
        echo "mutants: $id survives its test and is proved equivalent ($(basename "$survivors"))"
        proved=$((proved + 1))
        ;;
      waived)
        echo "mutants: $id survives and is waived ($(basename "$survivors"))"
        waived=$((waived + 1))
        ;;
      survives)
        echo "mutants: $id survives, recorded in $(basename "$survivors") and the known-issues list"
        known=$((known + 1))
        ;;
    esac
  done
  for id in $(awk '$2 == "killed" { print $1 }' <<< "$results"); do
    if awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$survivors"; then
      echo "mutants: $id is killed now; take it out of $(basename "$survivors")"
    fi
  done
  failed=$((survived - known - proved - waived + broken + timed_out + gone + baseline))
  echo "mutants: $proved survivors proved equivalent, $waived waived"

  # At most two faults of a table may be waived
  waived_rows=$(awk -F'\t' '$2 == "waived"' "$survivors" | wc -l)
  if [ "$waived_rows" -gt 2 ]; then
    echo "mutants: $waived_rows faults waived in $(basename "$survivors"), more than two"
    failed=$((failed + 1))
  fi
  echo "known issues: $known recorded survivors"
  echo "$killed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

main "$@"
exit

#!/bin/bash
# Run mutants of the table, each on its own copy of rtl/, against the test named in its row
#
# Usage: run.sh [WORK_DIR] [ID...]
# A mutant is killed when its test fails, the testbench watchdog included. A build error,
# a line that no longer matches and a wall-clock time-out are reported apart and are no kill.
set -u

repo=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
work=${1:-$repo/build/mutants}
shift || true
limit=${MUTANT_TIME_LIMIT:-1200}
mkdir -p "$work"

if [ ! -f "$table" ]; then
  echo "mutants: no table at $table"
  exit 1
fi

killed=0
survived=0
broken=0
timed_out=0
gone=0
total_start=$(date +%s)

while IFS=$'\t' read -r id file line old new operator class test seed; do
  case "$id" in
    M[0-9]*) ;;
    *) continue ;;
  esac
  if [ "$#" -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  start=$(date +%s)
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$repo/rtl" "$copy/rtl"

  # Plant the fault, only where the line still reads as drawn
  target=$copy/$file
  if [ ! -f "$target" ] || [ "$(sed -n "${line}p" "$target")" != "$old" ]; then
    echo "mutants: $id line gone ($file:$line)"
    gone=$((gone + 1))
    continue
  fi
  OLD_TEXT=$old NEW_TEXT=$new python3 - "$target" "$line" <<'EOF'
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

  # Build check of the mutated design
  sed "s#^rtl/#$copy/rtl/#" "$repo/rtl/cha_top.f" > "$copy/rtl.f"
  if ! slang -q -f "$copy/rtl.f" --top cha_top > "$copy/build.log" 2>&1; then
    echo "mutants: $id build error ($file:$line $operator), see $copy/build.log"
    broken=$((broken + 1))
    continue
  fi

  # Run the test on the copy
  timeout "$limit" make -s -C "$repo" sim TEST="$test" SEED="$seed" RTL_DIR="$copy/rtl" \
    BUILD="$copy/build" > "$copy/sim.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))
  if [ "$code" -eq 124 ]; then
    verdict="time-out"
    timed_out=$((timed_out + 1))
  elif ! grep -q "^TEST $test starting" "$copy/sim.log"; then
    verdict="build error"
    broken=$((broken + 1))
  elif [ "$code" -eq 0 ] && grep -q "^TEST $test PASSED" "$copy/sim.log"; then
    verdict="survived"
    survived=$((survived + 1))
  else
    verdict="killed"
    killed=$((killed + 1))
  fi
  echo "mutants: $id $verdict by $test seed $seed in $seconds s ($class, $operator, $file:$line)"
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken build errors, $timed_out time-outs," \
  "$gone lines gone, $(($(date +%s) - total_start)) s in all"
echo "$killed passed, $((survived + broken + timed_out + gone)) failed"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$timed_out" -eq 0 ] && [ "$gone" -eq 0 ]

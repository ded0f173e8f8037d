#!/usr/bin/env bash
# Run the regression lists: one line a test, "name seed [mark...]"; unit:NAME runs a unit
# testbench. Marks: known-issue, simulator-only (not run in the Verilator build) and random-start
# (the design starts from random two-state values drawn from the seed; simulator only). TB=rc runs
# the region cache's testbench through its own make target, with its results kept apart, and TB=sys
# the system testbench in the same way.
set -u
lists=("$@")
repo=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$repo/build}
jobs=${JOBS:-$(nproc)}
sim_binary=${SIM_BINARY:-}
size=${SIZE:-product}
tb=${TB:-}
sim_target=sim
[ "$tb" = rc ] && sim_target=rc-sim
[ "$tb" = sys ] && sim_target=sys-sim
results=$build/results${tb:+_$tb}${sim_binary:+_verilator}_$size
size_opts=""
[ "$size" = formal ] && size_opts="+define+CHA_FORMAL_SIZE"
rm -rf "$results"
mkdir -p "$results"

# Run one test and record its verdict
run_one() {
  local name=$1 seed=$2
  shift 2
  local known="" only="" start_state="" mark
  for mark in "$@"; do
    case "$mark" in
      known-issue) known=$mark ;;
      simulator-only) only="simulator only" ;;
      random-start) start_state=$seed; only="random start, simulator only" ;;
      *) only="unknown mark $mark" ;;
    esac
  done
  local id=${name#unit:}_${seed}${start_state:+_random_start}
  local label="$name seed $seed${start_state:+ from random start $start_state}"
  local log=$results/$id.log
  local verdict=$results/$id.verdict
  local target="$sim_target TEST=$name"
  case "$name" in
    unit:*) name=${name#unit:}; target="unit UNIT=$name" ;;
  esac

  # Refuse a mark the script does not know
  if [[ $only == "unknown mark"* ]]; then
    echo "FAIL $name $seed" > "$verdict"
    echo "FAIL  $label: $only in the test list"
    return
  fi

  local command=(make -s -C "$repo" $target SEED="$seed" SIM_OPTS="$size_opts" START_STATE="$start_state")
  if [ -n "$sim_binary" ]; then
    if [ -n "$only" ]; then
      echo "SKIP $name $seed $known" > "$verdict"
      echo "SKIP  $label ($only, see the test list)"
      return
    fi
    command=("$sim_binary" +test="$name" +seed="$seed" +case_dir="$repo/dv/tests/cases")
  fi
  if timeout 1200 "${command[@]}" > "$log" 2>&1 \
      && grep -q "^TEST $name PASSED" "$log"; then
    echo "PASS $name $seed $known" > "$verdict"
    echo "PASS  $label"
  else
    echo "FAIL $name $seed $known" > "$verdict"
    echo "FAIL  $label${known:+ ($known)}: see $log"
    grep -m 5 -E "FAILED|Error|error" "$log" | sed 's/^/      /'
  fi
}
export -f run_one
export repo results sim_binary size_opts sim_target

entries=$(cat "${lists[@]}" | grep -vE '^\s*(#|$)')
total=$(echo "$entries" | grep -c .)
echo "Running $total tests on $jobs jobs"
echo "$entries" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"'

passed=$(cat "$results"/*.verdict 2>/dev/null | grep -c "^PASS")
failed=$(cat "$results"/*.verdict 2>/dev/null | grep "^FAIL" | grep -vc " known-issue$")
known=$(cat "$results"/*.verdict 2>/dev/null | grep -c "^FAIL .* known-issue$")
skipped=$(cat "$results"/*.verdict 2>/dev/null | grep -c "^SKIP")
ran=$(ls "$results"/*.verdict 2>/dev/null | wc -l)
if [ "$ran" -ne "$total" ]; then
  echo "error: $total tests listed but $ran verdicts written"
  failed=$((failed + total - ran))
fi
if [ "$total" -eq 0 ]; then
  echo "error: no tests listed"
  failed=1
fi
echo "known issues: $known listed tests failed as recorded in the known-issues list"
if [ "$skipped" -gt 0 ]; then
  echo "$passed passed, $failed failed, $skipped skipped"
else
  echo "$passed passed, $failed failed"
fi
[ "$failed" -eq 0 ]

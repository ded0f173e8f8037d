#!/usr/bin/env bash
# Protocol model runs
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="${1:-$root/build/model}"
threads="${THREADS:-8}"
only="${RUNS:-}"
status=0
ran=0

# Each run is a model, a configuration name, the constants it overrides and,
# for a run with one rule taken out, the error that the checker must report
# (blanks written as underscores). A run may also set its checker threads;
# one thread gives the shortest counterexample and so the same error each time.
runs=(
  "cha_protocol victims NL=2 NR=2 QUIESCE=false FAIL=false WRITE_PARTIAL=false SILENT_DROP=false BUDGET=4"
  "cha_protocol regions NL=1 NR=2 QUIESCE=true FAIL=true BUDGET=4"
  "cha_protocol victim_fail NL=2 NR=1 QUIESCE=true FAIL=true SILENT_DROP=false BUDGET=4"
  "cha_protocol no_read_own_recall NL=1 NR=2 FAIL=false FIX_QUIESCE_READ_OWN=false expect=region_isolated_while_it_holds_a_line"
  "cha_protocol no_outbound_drain NL=1 NR=2 FAIL=false FIX_QUIESCE_OUTBOUND=false expect=region_isolated_with_a_request_unanswered"
  "cha_pipeline base"
  "cha_pipeline no_insert_bypass FIX_INSERT_BYPASS=false expect=line_has_two_heads"
  "cha_pipeline no_victim_forward FIX_FORWARD_VICTIM=false expect=lookup_missed_a_line_in_the_victim_buffer"
  "cha_pipeline no_park_check FIX_PARK_CHECK=false expect=no_parked_request_misses_its_wake-up"
  "cha_pipeline no_reserve FIX_RESERVE=false expect=allocation_served_within_its_FIFO_position"
  "cha_pipeline no_level_wake FIX_LEVEL_WAKE=false expect=deadlock"
  "cha_rc_protocol victims"
  "cha_rc_protocol errors ERRORS=true BUDGET=3"
  "cha_rc_protocol ways NW=2 NL=3 BUDGET=3"
  "cha_rc_protocol no_victim_cam FIX_VICTIM_CAM=false threads=1 expect=read-own_for_a_line_with_a_writeback_entry"
  "cha_rc_protocol no_tag_bypass FIX_TAG_BYPASS=false threads=1 expect=a_line_is_in_the_array_or_a_miss_entry,_not_both"
  "cha_rc_protocol no_macro_stall FIX_MACRO_STALL=false threads=1 expect=load_returned_stale_data"
  "cha_rc_protocol no_replay_order FIX_REPLAY_ORDER=false threads=1 expect=requests_to_a_line_complete_out_of_order"
  "cha_rc_protocol no_unsent_answer FIX_UNSENT_ANSWER=false threads=1 expect=recall_answered_without_the_line's_dirty_data"
  "cha_rc_protocol no_free_same_cycle FIX_FREE_SAME_CYCLE=false expect=deadlock"
  "cha_rc_protocol no_ack_hold NW=2 NL=3 BUDGET=3 FIX_ACK_HOLD=false expect=deadlock"
  "cha_rc_protocol no_turns NW=2 NL=3 BUDGET=3 FIX_TURNS=false threads=1 expect=a_recall_waits_behind_one_fill_at_most"
)

mkdir -p "$build"

for tool in rumur cc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

for run in "${runs[@]}"; do
  read -r model config rest <<< "$run"
  name="${model}_${config}"
  if [ -n "$only" ] && ! grep -qw -- "$name" <<< "$only"; then
    continue
  fi
  src="$root/model/$model.m"
  expect=""
  run_threads="$threads"
  ran=$((ran + 1))
  echo "model: $name: generating"

  # Apply the configuration's constants
  if [ ! -f "$src" ]; then
    echo "model: $name: FAIL (no source $src)"
    status=1
    continue
  fi
  cp "$src" "$build/$name.m"
  for item in $rest; do
    key="${item%%=*}"
    value="${item#*=}"
    if [ "$key" = expect ]; then
      expect="${value//_/ }"
      continue
    fi
    if [ "$key" = threads ]; then
      run_threads="$value"
      continue
    fi
    if ! grep -Eq "^  $key: " "$build/$name.m"; then
      echo "model: $name: FAIL (no constant $key)"
      status=1
      continue 2
    fi
    sed -i -E "s/^  $key: .*;/  $key: $value;/" "$build/$name.m"
  done

  # Generate and compile the checker
  # The pipeline's clock rule is always enabled, so only a stutter shows a hang
  deadlock=stuck
  if [ "$model" = cha_pipeline ] || [ "$model" = cha_rc_protocol ]; then
    deadlock=stuttering
  fi
  if ! rumur --threads "$run_threads" --deadlock-detection "$deadlock" \
      --output "$build/$name.c" "$build/$name.m" > "$build/$name.rumur.log" 2>&1; then
    cat "$build/$name.rumur.log"
    echo "model: $name: FAIL (rumur)"
    status=1
    continue
  fi
  if ! cc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
      > "$build/$name.cc.log" 2>&1; then
    tail -n 20 "$build/$name.cc.log"
    echo "model: $name: FAIL (compile)"
    status=1
    continue
  fi

  # Check it
  echo "model: $name: checking"
  start=$(date +%s)
  "$build/$name" > "$build/$name.log" 2>&1
  rc=$?
  elapsed=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -n 1)
  found=$(awk '/error trace for the error/ { on = 1; next } on && NF { sub(/^[[:space:]]+/, ""); print; exit }' "$build/$name.log")
  if [ -z "$found" ]; then
    found=$(grep -m 1 -E 'cover ".*" not hit' "$build/$name.log" | sed -E 's/^[[:space:]]+//')
  fi
  if [ -z "$expect" ]; then
    if [ $rc -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
      covers=$(grep -c 'cover ".*" hit' "$build/$name.log")
      echo "model: $name: PASS, ${states:-states not reported}, ${covers} covers hit, ${elapsed} s"
    else
      echo "model: $name: FAIL (exit $rc: ${found:-no verdict}), ${states:-states not reported}, ${elapsed} s, log $build/$name.log"
      status=1
    fi
  else
    if [ $rc -ne 0 ] && grep -qF -- "$expect" <<< "$found"; then
      echo "model: $name: PASS (found the expected error: $found), ${states:-states not reported}, ${elapsed} s"
    else
      echo "model: $name: FAIL (expected \"$expect\", got \"${found:-no error}\", exit $rc), ${elapsed} s, log $build/$name.log"
      status=1
    fi
  fi
done

if [ $ran -eq 0 ]; then
  echo "model: no run matches RUNS=$only"
  status=1
elif [ $status -eq 0 ]; then
  echo "model: all $ran runs passed"
else
  echo "model: some runs failed"
fi
exit $status

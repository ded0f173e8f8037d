#!/usr/bin/env bash
# Summarize a synthesis log: cells, registers, area and slack at the clock
set -u
log=$1
summary=$(grep -m 1 "\[FLOW-040\]" "$log") || { echo "synth: no result line in $log"; exit 1; }
critical=$(grep -m 1 "\[FLOW-046\]" "$log" | sed 's/.*latest path runs from //; s/; report_estimate.*//')
echo "synth: ${summary#*] }"
[ -n "$critical" ] && echo "synth: critical path from $critical"
if grep -q "\[FLOW-042\]" "$log"; then
  echo "synth: the clock was relaxed, so the target is missed"
  exit 1
fi
case "$summary" in
  *"is met"*) exit 0 ;;
  *) echo "synth: 333 MHz not met"; exit 1 ;;
esac

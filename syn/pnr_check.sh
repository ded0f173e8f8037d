#!/usr/bin/env bash
# Read the layout reports of one unit and check them against the sign-off rules
set -u
unit=$1
reports=$2
signoff=$reports/6_signoff.rpt
drc=$reports/5_route_drc.rpt
failed=0

fail() {
  echo "pnr: $unit: $*"
  failed=1
}

[ -f "$signoff" ] || { echo "pnr: $unit: no sign-off report $signoff"; exit 1; }
[ -f "$drc" ] || { echo "pnr: $unit: no router DRC report $drc"; exit 1; }

# Every line of the sign-off report must be one of the forms read below
unparsed=$(grep -v -c -E '^(cells|hold|nets|slack) ' "$signoff")
[ "$unparsed" -eq 0 ] || fail "$unparsed unparsed lines in $signoff"

# Cells and area
line=$(grep -E '^cells [0-9]+ macros [0-9]+ area [0-9.]+ core [0-9.]+$' "$signoff")
[ -n "$line" ] || fail "no cell count in $signoff"
read -r _ cells _ macros _ area _ core <<< "$line"
echo "pnr: $unit: ${cells:-?} cells, ${macros:-?} macros, cell area ${area:-?} um2 in a core of ${core:-?} um2"
line=$(grep -E '^hold buffers [0-9]+$' "$signoff")
if [ -z "$line" ] || [ -z "${cells:-}" ]; then
  fail "no hold buffer count in $signoff"
else
  read -r _ _ hold <<< "$line"
  echo "pnr: $unit: $((cells - hold)) cells before hold repair, $hold hold buffers"
fi

# Routing
line=$(grep -E '^nets signal [0-9]+ unrouted [0-9]+$' "$signoff")
if [ -z "$line" ]; then
  fail "no net count in $signoff"
else
  read -r _ _ nets _ unrouted <<< "$line"
  echo "pnr: $unit: $nets signal nets, $unrouted without a wire"
  [ "$unrouted" -eq 0 ] || fail "$unrouted nets not routed"
fi
violations=$(grep -c '^violation type: ' "$drc")
unparsed=$(grep -v -c -E '^(violation type: |\s+srcs: |\s+bbox = |\s*$)' "$drc")
[ "$unparsed" -eq 0 ] || fail "$unparsed unparsed lines in $drc"
echo "pnr: $unit: $violations router DRC violations"
[ "$violations" -eq 0 ] || fail "router DRC violations"

# Slack at each corner, in picoseconds
for corner in WC BC; do
  for check in setup hold; do
    line=$(grep -E "^slack $corner $check " "$signoff")
    if ! [[ "$line" =~ ^slack\ $corner\ $check\ worst\ (-?[0-9.]+)\ total\ (-?[0-9.]+)\ endpoints\ ([0-9]+)$ ]]; then
      fail "no $check slack for corner $corner in $signoff"
      continue
    fi
    worst=${BASH_REMATCH[1]}
    total=${BASH_REMATCH[2]}
    echo "pnr: $unit: $corner $check worst slack $worst ps, total negative $total ps over ${BASH_REMATCH[3]} endpoints"
    awk -v slack="$worst" 'BEGIN { exit !(slack < 0) }' && fail "negative $check slack at $corner"
  done
done

if [ "$failed" -eq 0 ]; then
  echo "pnr: $unit: PASS"
else
  echo "pnr: $unit: FAIL"
fi
exit "$failed"

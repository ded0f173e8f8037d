#!/bin/bash
# Region cache proofs of deliberate test bugs: rc_prove.sh [WORK_DIR] [ID...]
set -u

repo=$(cd "$(dirname "$0")/../../.." && pwd)
table=$repo/dv/mutants/rc_mutants.tsv
proofs=$repo/dv/mutants/proofs
work=${1:-$repo/build/mutants/rc_proofs}
shift || true
jobs=${PROOF_JOBS:-2}
mkdir -p "$work"
work=$(cd "$work" && pwd)

# Every proof file names its fault (rc_RC19.eqy); without arguments all of them run
ids=("$@")
if [ "${#ids[@]}" -eq 0 ]; then
  mapfile -t ids < <(for config in "$proofs"/rc_RC*.eqy; do
    [ -f "$config" ] && basename "$config" .eqy | sed 's/^rc_//'
  done | sort -u)
fi

# Plant one fault in a copy of rtl/ and prove the copy equal to rtl/
prove() {
  local id=$1 dir=$work/$1 config=$proofs/rc_$1.eqy row file line old new start result
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table" | head -n 1)
  if [ -z "$row" ] || [ ! -f "$config" ]; then
    echo "prove: $id has no table row or no proof file"
    return 1
  fi
  file=$(cut -f 2 <<< "$row")
  line=$(cut -f 3 <<< "$row")
  old=$(cut -f 4 <<< "$row")
  new=$(cut -f 5 <<< "$row")
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$repo/rtl" "$dir/rtl"

  # Find the fault's text nearest its recorded line, as the mutant runner does
  if ! OLD_TEXT=$old NEW_TEXT=$new python3 - "$dir/$file" "$line" << 'PY'; then
import os
import sys
path = sys.argv[1]
with open(path) as handle:
    lines = handle.read().split("\n")
hits = [number for number, text in enumerate(lines) if text == os.environ["OLD_TEXT"]]
if not hits:
    sys.exit(1)
place = min(hits, key=lambda number: abs(number + 1 - int(sys.argv[2])))
lines[place] = os.environ["NEW_TEXT"]
with open(path, "w") as handle:
    handle.write("\n".join(lines))
PY
    echo "prove: $id line not found in $file"
    return 1
  fi

  # Write the file lists, plain and with the two-port RAM wrapper as a black box. The box fits a
  # unit with one such RAM only, because every instance takes the ports of the first.
  sed "s#^rtl/#$repo/rtl/#" "$repo/rtl/cha_rc_top.f" > "$dir/gold.f"
  sed "s#^rtl/#$dir/rtl/#" "$repo/rtl/cha_rc_top.f" > "$dir/gate.f"
  for side in gold gate; do
    grep -v '/cha_ram_1r1w.sv$' "$dir/$side.f" > "$dir/$side-box.f"
    echo "$proofs/rc_ram_1r1w_box.sv" >> "$dir/$side-box.f"
  done
  sed -e "s#@GOLD_LIST@#$dir/gold.f#g" -e "s#@GATE_LIST@#$dir/gate.f#g" \
    -e "s#@GOLD_BOX_LIST@#$dir/gold-box.f#g" -e "s#@GATE_BOX_LIST@#$dir/gate-box.f#g" \
    "$config" > "$dir/$id.eqy"
  echo "prove: $id.eqy running"
  start=$(date +%s)
  (cd "$dir" && eqy -f -j "$jobs" -d eqy "$id.eqy" > eqy.log 2>&1)
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir/eqy.log" | tail -n 1)
  echo "prove: $id.eqy ${result:-NO RESULT} in $(($(date +%s) - start)) s, log in $dir/eqy.log"
  [ "$result" = "PASS" ]
}

failed=0
for id in "${ids[@]}"; do
  prove "$id" || failed=$((failed + 1))
done
echo "prove: $((${#ids[@]} - failed)) faults proved, $failed not"
[ "$failed" -eq 0 ]

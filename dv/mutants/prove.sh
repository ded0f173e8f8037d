#!/bin/bash
# Equivalence proof of deliberate test bugs: prove.sh [WORK_DIR] [ID...]
set -u

repo=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
proofs=$repo/dv/mutants/proofs
work=${1:-$repo/build/mutants/proofs}
shift || true
jobs=${PROOF_JOBS:-2}
mkdir -p "$work"

# Every proof file names its fault; without arguments all of them run
ids=("$@")
if [ "${#ids[@]}" -eq 0 ]; then
  for config in "$proofs"/M*.eqy; do
    ids+=("$(basename "$config" .eqy)")
  done
fi

# Write the file lists, plain and with the RAM wrapper as a black box. The box fits a design with
# one RAM size only, because every instance takes the ports of the first.
file_list() {
  local rtl=$1 list=$2
  sed "s#^rtl/#$rtl/#" "$repo/rtl/cha_top.f" > "$list.f"
  grep -v '/cha_ram_1r1w.sv$' "$list.f" > "$list-box.f"
  echo "$proofs/cha_ram_1r1w_box.sv" >> "$list-box.f"
}

# Plant one fault in a copy of rtl/ and prove the copy equal to rtl/
prove() {
  local id=$1 dir=$work/$1 row file line old new start result
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table" | head -n 1)
  if [ -z "$row" ] || [ ! -f "$proofs/$id.eqy" ]; then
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

  # Find the fault's text in its file, wherever edits have moved it; where it stands more
  # than once, take the place nearest the recorded line, as the mutant runner does
  if ! OLD_TEXT=$old NEW_TEXT=$new python3 - "$dir/$file" "$line" << 'EOF'; then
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
EOF
    echo "prove: $id line not found in $file"
    return 1
  fi

  file_list "$repo/rtl" "$dir/gold"
  file_list "$dir/rtl" "$dir/gate"
  sed -e "s#@GOLD_LIST@#$dir/gold.f#g" -e "s#@GATE_LIST@#$dir/gate.f#g" \
    -e "s#@GOLD_BOX_LIST@#$dir/gold-box.f#g" -e "s#@GATE_BOX_LIST@#$dir/gate-box.f#g" \
    "$proofs/$id.eqy" > "$dir/$id.eqy"
  echo "prove: $id running"
  start=$(date +%s)
  (cd "$dir" && eqy -f -j "$jobs" -d eqy "$id.eqy" > eqy.log 2>&1)
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir/eqy.log" | tail -n 1)
  echo "prove: $id ${result:-NO RESULT} in $(($(date +%s) - start)) s, log in $dir/eqy.log"
  [ "$result" = "PASS" ]
}

failed=0
for id in "${ids[@]}"; do
  prove "$id" || failed=$((failed + 1))
done
echo "prove: $((${#ids[@]} - failed)) proved, $failed not proved"
[ "$failed" -eq 0 ]

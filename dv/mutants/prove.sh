#!/bin/bash
# Proofs of deliberate test bugs: prove.sh [WORK_DIR] [ID...]
# MUTANT_SET=rc takes the region cache's table and file list instead of the home's.
set -u

repo=$(cd "$(dirname "$0")/../.." && pwd)
case ${MUTANT_SET:-home} in
  home)
    table=${MUTANT_TABLE:-$repo/dv/mutants/mutants.tsv}
    top_list=$repo/rtl/cha_top.f
    prefix=M
    ;;
  rc)
    table=${MUTANT_TABLE:-$repo/dv/mutants/rc_mutants.tsv}
    top_list=$repo/rtl/cha_rc_top.f
    prefix=RC
    ;;
  *)
    echo "prove: unknown set $MUTANT_SET"
    exit 1
    ;;
esac
proofs=$repo/dv/mutants/proofs
work=${1:-$repo/build/mutants/proofs}
shift || true
jobs=${PROOF_JOBS:-2}
mkdir -p "$work"
work=$(cd "$work" && pwd)

# Every proof file names its fault (M19.eqy, M04_region_ctrl.sby); without arguments all of
# the set's run
ids=("$@")
if [ "${#ids[@]}" -eq 0 ]; then
  mapfile -t ids < <(for config in "$proofs"/"$prefix"[0-9]*.eqy "$proofs"/"$prefix"[0-9]*.sby; do
    [ -f "$config" ] && basename "$config" | sed 's/[_.].*//'
  done | sort -u)
fi

# Write the file lists, plain and with the RAM wrapper as a black box. The box fits a design with
# one RAM size only, because every instance takes the ports of the first.
file_list() {
  local rtl=$1 list=$2
  sed "s#^rtl/#$rtl/#" "$top_list" > "$list.f"
  grep -v '/cha_ram_1r1w.sv$' "$list.f" > "$list-box.f"
  echo "$proofs/cha_ram_1r1w_box.sv" >> "$list-box.f"
}

# Copy the proof harnesses with the right-hand sides of the row's old and new text filled in,
# for a harness that forms both values of the faulty line itself
fill_harnesses() {
  local dir=$1 old=$2 new=$3 harness
  mkdir -p "$dir/proofs"
  for harness in "$proofs"/*.sv; do
    OLD_TEXT=$old NEW_TEXT=$new python3 -c 'import os, sys
def value(text):
    return text.split(" = ", 1)[1].strip().rstrip(";") if " = " in text else "@NO_VALUE@"
text = open(sys.argv[1]).read()
text = text.replace("@OLD_VALUE@", value(os.environ["OLD_TEXT"]))
text = text.replace("@NEW_VALUE@", value(os.environ["NEW_TEXT"]))
open(sys.argv[2], "w").write(text)' "$harness" "$dir/proofs/$(basename "$harness")"
  done
}

# Run one SymbiYosys file and report each of its tasks. sby exits 0 only if every task ended as
# the file expects, which is a pass unless the task is marked to expect a failure.
run_sby() {
  local dir=$1 name=$2 log start code
  log=$dir/${name%.sby}.log
  start=$(date +%s)
  (cd "$dir" && TMPDIR=/tmp sby -j "$jobs" -f "$name" > "$log" 2>&1)
  code=$?
  awk '
    /summary: Elapsed clock time/ { task = $3; gsub(/[][]/, "", task); t = $NF; gsub(/[()]/, "", t); took[task] = t }
    / DONE \(/ { task = $3; gsub(/[][]/, "", task); status = $0; sub(/.*DONE \(/, "", status); sub(/\).*/, "", status)
      split(status, part, ", rc=")
      order[++n] = task; result[task] = part[1]; expected[task] = (part[2] == "0") ? "as expected" : "not as expected" }
    END { for (i = 1; i <= n; i++) printf "prove: %s %s in %s s, %s\n", order[i], result[order[i]], took[order[i]], expected[order[i]] }
  ' "$log"
  echo "prove: $name sby exit $code in $(($(date +%s) - start)) s, log in $log"
  [ "$code" -eq 0 ]
}

# Plant one fault in a copy of rtl/ and run every proof file of the fault. An eqy file proves the
# copy equal to rtl/, and an sby file runs a property proof with a harness of its own.
prove() {
  local id=$1 dir=$work/$1 row file line old new start result config name failed=0
  local configs=()
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table" | head -n 1)
  for config in "$proofs/$id.eqy" "$proofs/${id}"_*.sby; do
    [ -f "$config" ] && configs+=("$config")
  done
  if [ -z "$row" ] || [ "${#configs[@]}" -eq 0 ]; then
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
  fill_harnesses "$dir" "$old" "$new"
  # The faulty file once more with its module renamed NAME_fault, so that a miter can elaborate
  # the original and the faulty unit together and read the state of both
  mkdir -p "$dir/fault"
  sed -E 's/^module[[:space:]]+([A-Za-z0-9_]+)/module \1_fault/' "$dir/$file" \
    > "$dir/fault/$(basename "$file")"
  for config in "${configs[@]}"; do
    name=$(basename "$config")
    sed -e "s#@GOLD_LIST@#$dir/gold.f#g" -e "s#@GATE_LIST@#$dir/gate.f#g" \
      -e "s#@GOLD_BOX_LIST@#$dir/gold-box.f#g" -e "s#@GATE_BOX_LIST@#$dir/gate-box.f#g" \
      -e "s#@PROOFS@#$dir/proofs#g" -e "s#@FAULT_FILE@#$dir/fault/$(basename "$file")#g" \
      "$config" > "$dir/$name"
    echo "prove: $name running"
    case $name in
      *.eqy)
        start=$(date +%s)
        (cd "$dir" && eqy -f -j "$jobs" -d eqy "$name" > eqy.log 2>&1)
        result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir/eqy.log" | tail -n 1)
        echo "prove: $name ${result:-NO RESULT} in $(($(date +%s) - start)) s, log in $dir/eqy.log"
        [ "$result" = "PASS" ] || failed=1
        ;;
      *.sby)
        run_sby "$dir" "$name" || failed=1
        ;;
    esac
  done
  [ "$failed" -eq 0 ]
}

failed=0
for id in "${ids[@]}"; do
  prove "$id" || failed=$((failed + 1))
done
echo "prove: $((${#ids[@]} - failed)) faults with every proof file as expected, $failed not"
[ "$failed" -eq 0 ]

#!/bin/bash
# Proof runner: run.sh [WORK_DIR]
set -u

repo=$(cd "$(dirname "$0")/.." && pwd)
work=${1:-$repo/build/sva/formal}
rtl_dir=${RTL_DIR:-$repo/rtl}
jobs=${FORMAL_JOBS:-$(nproc)}
mkdir -p "$work"

# Build the file list: the product list, then the environment
{
  sed "s#^rtl/#$rtl_dir/#" "$repo/rtl/cha_top.f"
  for file in cha_formal_pkg cha_formal_agent cha_formal_memory cha_formal_top; do
    echo "$repo/formal/$file.sv"
  done
} > "$work/cha_formal.f"

# Run one proof in the work folder, so nothing is written into formal/. Only a pass counts:
# a failed, undecided or crashed proof fails the run.
run_proof() {
  local name=$1 start code result
  cp "$repo/formal/$name.sby" "$work/$name.sby"
  echo "formal: $name running"
  start=$(date +%s)
  (cd "$work" && sby -f "$name.sby" > "$name.log" 2>&1)
  code=$?
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$work/$name.log" | tail -n 1)
  echo "formal: $name ${result:-NO RESULT} in $(($(date +%s) - start)) s (sby exit $code)"
  if [ "$code" -eq 0 ] && [ "$result" = "PASS" ]; then
    echo pass > "$work/$name.verdict"
  else
    echo fail > "$work/$name.verdict"
    grep -E "Assert failed|failed assertion|Unreached cover|ERROR|timeout" "$work/$name.log" \
      | head -n 5
  fi
}
export -f run_proof
export repo work

rm -f "$work"/*.verdict
for sby_file in "$repo"/formal/*.sby; do
  basename "$sby_file" .sby
done | xargs -P "$jobs" -I {} bash -c 'run_proof {}'

# Every proof must have passed
total=$(ls "$repo"/formal/*.sby | wc -l)
passed=$(cat "$work"/*.verdict 2> /dev/null | grep -c '^pass$')
failed=$((total - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

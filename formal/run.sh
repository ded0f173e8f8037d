#!/bin/bash
# Run every proof in formal/ at the formal size; fail on any failed or undecided proof
set -u

repo=$(cd "$(dirname "$0")/.." && pwd)
work=${1:-$repo/build/sva/formal}
rtl_dir=${RTL_DIR:-$repo/rtl}
mkdir -p "$work"

# Build the file list: the product list, then the environment
{
  sed "s#^rtl/#$rtl_dir/#" "$repo/rtl/cha_top.f"
  for file in cha_formal_pkg cha_formal_agent cha_formal_memory cha_formal_top; do
    echo "$repo/formal/$file.sv"
  done
} > "$work/cha_formal.f"

# Run each proof in the work folder, so nothing is written into formal/
status=0
passed=0
failed=0
for sby_file in "$repo"/formal/*.sby; do
  name=$(basename "$sby_file" .sby)
  cp "$sby_file" "$work/$name.sby"
  echo "formal: $name running"
  start=$(date +%s)
  (cd "$work" && sby -f "$name.sby" > "$name.log" 2>&1)
  code=$?
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$work/$name.log" | tail -n 1)
  echo "formal: $name ${result:-NO RESULT} in $(($(date +%s) - start)) s (sby exit $code)"
  if [ "$code" -eq 0 ] && [ "$result" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    status=1
    grep -E "Assert failed|Unreached cover|ERROR|timeout" "$work/$name.log" | head -n 5
  fi
done

echo "$passed passed, $failed failed"
exit $status

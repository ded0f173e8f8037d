#!/bin/bash
# Proof runner: run.sh [WORK_DIR] [ci|deep], FORMAL_ONLY=REGEX for some proofs by name
set -u

repo=$(cd "$(dirname "$0")/.." && pwd)
work=${1:-$repo/build/formal}
set_name=${2:-ci}
rtl_dir=${RTL_DIR:-$repo/rtl}
jobs=${FORMAL_JOBS:-$(nproc)}

case "$set_name" in
  ci) proof_dirs="$repo/formal $repo/formal/rc" ;;
  deep) proof_dirs="$repo/formal/deep" ;;
  *)
    echo "formal: unknown proof set $set_name"
    exit 1
    ;;
esac

work=$work/$set_name
mkdir -p "$work"

# Build the file list: the product list, the environment and the invariants
{
  sed "s#^rtl/#$rtl_dir/#" "$repo/rtl/cha_top.f"
  for file in cha_formal_pkg cha_formal_agent cha_formal_memory cha_formal_top; do
    echo "$repo/formal/$file.sv"
  done
  echo "$repo/dv/sva/cha_invariant_checker.sv"
} > "$work/cha_formal.f"

# Build the region cache's file list: its product list and its environment
{
  sed "s#^rtl/#$rtl_dir/#" "$repo/rtl/cha_rc_top.f"
  echo "$repo/formal/rc/cha_rc_formal_top.sv"
} > "$work/cha_rc_formal.f"

# Run one proof in the work folder, so nothing is written into formal/. Only a pass counts:
# a failed, undecided, timed-out or crashed proof fails the run. Each proof sets its own time
# limit in its options, and the hard limit here ends a proof that overruns it.
run_proof() {
  local path=$1 name start code result limit
  name=$(basename "$path" .sby)
  cp "$path" "$work/$name.sby"
  cp "$repo/formal/preset.ys" "$work/preset.ys"
  limit=$(sed -n 's/^timeout \([0-9]*\)/\1/p' "$work/$name.sby")
  echo "formal: $name running, limit ${limit:-none} s"
  start=$(date +%s)
  (cd "$work" && timeout $((${limit:-86400} + 120)) sby -f "$name.sby" > "$name.log" 2>&1)
  code=$?
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$work/$name.log" | tail -n 1)
  echo "formal: $name ${result:-NO RESULT} in $(($(date +%s) - start)) s (sby exit $code)"
  if [ "$code" -eq 0 ] && [ "$result" = "PASS" ]; then
    echo pass > "$work/$name.verdict"
  else
    echo fail > "$work/$name.verdict"
    grep -E "Assert failed|failed assertion|Unreached cover|ERROR|timeout|TIMEOUT" "$work/$name.log" \
      | head -n 5
  fi
}
export -f run_proof
export work repo

# Proof names are unique across the folders of a set, since they share the work folder
rm -f "$work"/*.verdict
paths=$(for dir in $proof_dirs; do ls "$dir"/*.sby 2> /dev/null; done)
if [ -n "${FORMAL_ONLY:-}" ]; then
  paths=$(echo "$paths" | grep -E "/(${FORMAL_ONLY})\.sby$")
fi
total=$(echo "$paths" | grep -c .)
if [ "$total" -eq 0 ]; then
  echo "formal: no proofs in $proof_dirs"
  exit 1
fi
duplicates=$(echo "$paths" | xargs -n 1 basename | sort | uniq -d)
if [ -n "$duplicates" ]; then
  echo "formal: proof names used twice: $duplicates"
  exit 1
fi
echo "formal: $total proofs of set $set_name on $jobs jobs"
echo "$paths" | xargs -P "$jobs" -I {} bash -c 'run_proof {}'

# Every proof must have passed, except those of its folder's known-issues list, which are reported
passed=0
failed=0
known=0
for path in $paths; do
  name=$(basename "$path" .sby)
  known_list=$(dirname "$path")/known_issues.list
  verdict=$(cat "$work/$name.verdict" 2> /dev/null)
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
  elif [ -f "$known_list" ] && grep -qx "$name" "$known_list"; then
    echo "formal: $name failed as recorded in the known-issues list"
    known=$((known + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed, $known failed as known issues"
[ "$failed" -eq 0 ]

#!/bin/bash
# Coverage check: run.sh BINARY DATA_DIR REPORT_DIR LIST...
# COVERAGE_FILES limits the count to files under the rtl folder (patterns, figures per file),
# COVERAGE_EXCLUSIONS names another exclusion list and COVERAGE_COVER=user counts cover properties
set -u

repo=$(cd "$(dirname "$0")/../.." && pwd)
binary=$1
data=$2
report=$3
shift 3
lists=("$@")
rtl_dir=${RTL_DIR:-$repo/rtl}
exclusions=${COVERAGE_EXCLUSIONS:-$repo/dv/coverage/exclusions.tsv}
report_opts=(--cover "${COVERAGE_COVER:-covergroup}")
if [ -n "${COVERAGE_FILES:-}" ]; then
  set -f
  report_opts+=(--files ${COVERAGE_FILES})
  set +f
fi

if [ ! -x "$binary" ]; then
  echo "coverage: error: no Verilator testbench at $binary"
  exit 1
fi

# Reuse the data of the last Verilator run of the lists if every test left a file after the build
entries=$(cat "${lists[@]}" | grep -vE '^\s*(#|$)' | grep -vE '\s(simulator-only|random-start)(\s|$)')
stale=0
while read -r name seed known; do
  file=$data/${name}_${seed}.dat
  if [ ! -f "$file" ] || [ "$file" -ot "$binary" ]; then
    [ -z "${known:-}" ] && stale=$((stale + 1))
  fi
done <<< "$entries"
if [ "$stale" -ne 0 ]; then
  echo "coverage: $stale tests have no data from this build; running the lists in Verilator"
  rm -rf "$data"
  SIM_BINARY=$repo/dv/coverage/run_sim.sh VL_BINARY=$binary COVERAGE_DATA=$data \
    bash "$repo/dv/run_tests.sh" "${lists[@]}"
  echo "coverage: the runs above are only a source of data here; make test judges them"
fi

# Every listed test must have left data, except a failing known issue
missing=0
files=()
while read -r name seed known; do
  file=$data/${name}_${seed}.dat
  if [ -f "$file" ] && [ ! "$file" -ot "$binary" ]; then
    files+=("$file")
  elif [ -n "${known:-}" ]; then
    echo "coverage: no data from $name seed $seed, a known issue"
  else
    echo "coverage: error: no data from $name seed $seed"
    missing=$((missing + 1))
  fi
done <<< "$entries"
[ "$missing" -eq 0 ] || exit 1

# Merge the runs and report
mkdir -p "$report"
echo "coverage: merging ${#files[@]} runs"
verilator_coverage --write "$report/merged.dat" "${files[@]}" > "$report/merge.log" 2>&1 || {
  cat "$report/merge.log"
  echo "coverage: error: merge failed"
  exit 1
}
python3 "$repo/dv/coverage/report.py" "$report/merged.dat" --rtl "$rtl_dir" --repo "$repo" \
  --exclusions "$exclusions" "${report_opts[@]}" > "$report/report.txt"
code=$?
grep -vE '^  (line|branch) ' "$report/report.txt"
echo "coverage: holes listed in $report/report.txt"
exit $code

#!/usr/bin/env bash
# Equivalence of one routed unit with its RTL
set -u
unit=$1 work=$2 filelist=$3 netlist=$4 stages=$5 extra=$6
shift 6
libs=("$@")

[ -f "$netlist" ] || { echo "equiv: $unit: no routed netlist $netlist"; exit 1; }

# The checker runs in the work folder and reads its inputs from one folder below
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

echo "equiv: $unit: writing the reference from the RTL"
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
# shellcheck disable=SC2086
if ! gatesyn ref --top "$unit" "${lib_args[@]}" -D CHA_RAM_MACROS $extra \
    --findings "$work/in/findings.txt" -f "$filelist" -o "$work/in/ref.v" > "$work/ref.log" 2>&1; then
  echo "equiv: $unit: reference not written, see $work/ref.log"
  exit 1
fi

# Unknown values of the reference may take any value where the RTL leaves them open
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_BUDGET_S:-1800}
report_json: 'report.json'
log_file: 'equiv.log'
JOB

echo "equiv: $unit: proving the routed netlist against the reference (golden_x $golden_x)"
cd "$work" || exit 1
start=$(date +%s)
eqcheck --config job.yaml > run.log 2>&1
status=$?
echo "equiv: $unit: exit $status after $(( $(date +%s) - start )) s, see $work/run.log"
tail -3 run.log | sed 's/^/      /'
[ "$status" -eq 0 ]

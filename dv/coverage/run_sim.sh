#!/bin/bash
# Verilator testbench run that keeps its coverage data, one file a test and seed
set -u
binary=${VL_BINARY:?VL_BINARY names the Verilator testbench binary}
data=${COVERAGE_DATA:?COVERAGE_DATA names the folder for coverage data}
test=""
seed=""

# Name the data file after the test and its seed
for argument in "$@"; do
  case "$argument" in
    +test=*) test=${argument#+test=} ;;
    +seed=*) seed=${argument#+seed=} ;;
  esac
done
mkdir -p "$data"
rm -f "$data/${test}_${seed}.dat"
exec "$binary" "$@" "+verilator+coverage+file+$data/${test}_${seed}.dat"

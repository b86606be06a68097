#!/bin/sh
# Runs one top-level test: run_top.sh <test> <seed> [plusargs]
test=$1
seed=$2
shift 2
bin=${DVTOP_BIN:-build/dvtop/obj/ev_tb_top}
# DVTOP_COVDIR asks for a coverage data file per run
if [ -n "$DVTOP_COVDIR" ]; then
  set -- "$@" +COVERAGE_FILE="$DVTOP_COVDIR/${test}_${seed}_$$.dat"
fi
"$bin" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@"
rc=$?
# exit code 2 means the testbench has printed its own FAIL line
if [ $rc -eq 2 ]; then
  exit 1
elif [ $rc -ne 0 ]; then
  echo "FAIL $test: simulator stopped with exit code $rc (assertion, error or crash above)"
  exit 1
fi

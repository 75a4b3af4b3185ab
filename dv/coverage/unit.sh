#!/usr/bin/env bash
# Run one unit testbench under Verilator with coverage
set -u

unit=$1
seed=$2
outdir=$3
jobs=${4:-2}
name="$unit.s$seed"
log="$outdir/$name.log"
data="$outdir/$name.dat"
result="$outdir/$name.result"
build="$outdir/$unit.obj"
time_limit=${UNIT_TIME_LIMIT:-600}

mkdir -p "$outdir"
rm -f "$data" "$result"
echo fail > "$result"
echo "coverage unit $unit seed $seed: building"

# Build the testbench with line, branch and user coverage
# The testbenches sample inside a cycle with fractional delays, which Verilator's
# default of 1ps/1ps rounds to zero, so give them the simulator's time scale.
if ! verilator --binary --timing --timescale 1ns/1ps --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --build-jobs "$jobs" -Mdir "$build" -o tb \
  --top-module "tb_$unit" -f "dv/unit/$unit/tb.f" > "$log" 2>&1; then
  echo "coverage unit $unit seed $seed: FAIL (build), log in $log"
  tail -n 20 "$log"
  exit 1
fi

# Run from a random initial state drawn from the seed
echo "coverage unit $unit seed $seed: running"
timeout "$time_limit" "$build/tb" "+verilator+seed+$seed" +verilator+rand+reset+2 \
  "+verilator+coverage+file+$data" >> "$log" 2>&1
status=$?

# Pass only on a clean exit with a PASS line, no error report and a coverage file
reason=""
if [[ $status -ne 0 ]]; then
  reason="exit status $status"
elif ! grep -Eq '^[[:space:]]*PASS[[:space:]]*$' "$log"; then
  reason="no PASS line"
elif grep -Eq '^(%Error|ERROR|FATAL)' "$log"; then
  reason="error reported"
elif [[ ! -s $data ]]; then
  reason="no coverage file"
fi

if [[ -z $reason ]]; then
  echo pass > "$result"
  echo "coverage unit $unit seed $seed: PASS"
else
  echo "coverage unit $unit seed $seed: FAIL ($reason), log in $log"
  tail -n 20 "$log"
  exit 1
fi

#!/usr/bin/env bash
# Run one unit testbench in the simulator
set -u

unit=$1
seed=$2
outdir=$3
name="$unit.s$seed"
log="$outdir/$name.log"
result="$outdir/$name.result"
# Units of the encryption engine are named mee_UNIT and live under dv/mee/unit
if [[ $unit == mee_* ]]; then
  tb_list="dv/mee/unit/${unit#mee_}/tb.f"
else
  tb_list="dv/unit/$unit/tb.f"
fi
time_limit=${UNIT_TIME_LIMIT:-600}

mkdir -p "$outdir"
rm -f "$result"
echo "unit $unit seed $seed: running"

# Fail at once when the file list is missing
if [[ ! -f "$tb_list" ]]; then
  echo "no file list $tb_list" > "$log"
  echo fail > "$result"
  echo "unit $unit seed $seed: FAIL (no file list)"
  exit 1
fi

# List the design modules of a file list, one module a file
list_modules() {
  local first second
  while read -r first second; do
    case $first in
      -f | -F) list_modules "$second" ;;
      rtl/macros/* | *_pkg.sv) ;;
      rtl/*.sv) basename "$first" .sv ;;
    esac
  done < "$1"
}

# Start every design register from a random value drawn from the seed
random_start=(--two-state="random:$seed")
for module in $(list_modules "$tb_list" | sort -u); do
  random_start+=(--two-state-module "$module")
done

# Run the testbench, with a time limit
timeout "$time_limit" poppy sim --timescale 1ns/1ps -f "$tb_list" \
  --top "tb_$unit" --seed "$seed" "${random_start[@]}" > "$log" 2>&1
status=$?

# Pass only on a clean exit with a PASS line and no error report
verdict=pass
reason=""
if [[ $status -ne 0 ]]; then
  verdict=fail
  reason="exit status $status"
elif ! grep -Eq '^[[:space:]]*PASS[[:space:]]*$' "$log"; then
  verdict=fail
  reason="no PASS line"
elif grep -Eq '^(ERROR|FATAL)' "$log"; then
  verdict=fail
  reason="error reported"
fi
echo "$verdict" > "$result"

if [[ $verdict == pass ]]; then
  echo "unit $unit seed $seed: PASS"
else
  echo "unit $unit seed $seed: FAIL ($reason), log in $log"
  tail -n 20 "$log"
  exit 1
fi

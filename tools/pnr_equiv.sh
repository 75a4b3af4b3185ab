#!/usr/bin/env bash
# Prove a routed netlist equal to its RTL with eqcheck, guided by the
# synthesis stages of the same run. Only a proof (exit 0) passes.
set -u

if [[ $# -lt 4 ]]; then
  echo "usage: pnr_equiv.sh EQ_DIR TOP ROUTED_NETLIST 'PARAMS' SOURCES.."
  exit 2
fi
eq_dir=$1
top=$2
routed=$3
params=$4
shift 4

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros=$(basename -s .sv rtl/macros/*.sv)

# Write the reference from the RTL, with the macros as black boxes
mkdir -p "$eq_dir/ref" "$eq_dir/net"
ref_args=(--top "$top" -o "$eq_dir/ref/ref.v")
for macro in $macros; do ref_args+=(--blackbox "$macro"); done
for param in $params; do ref_args+=(-G "$param"); done
if ! gatesyn ref "${ref_args[@]}" "$@" > "$eq_dir/ref.log" 2>&1; then
  echo "equiv: reference of $top failed, see $eq_dir/ref.log"
  exit 1
fi
cp "$routed" "$eq_dir/net/routed.v"

# List the slow-corner cell libraries that the netlist is mapped to
libs=""
for group in AO INVBUF OA SIMPLE SEQ; do
  lib=$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)
  libs+="${libs:+, }'$lib'"
done

# Write the job: the reference powers up as it must, an x in it may take any value.
# The AES engine's flat reference is past the default largest design, so the
# job allows four times that.
cat > "$eq_dir/job.yaml" <<JOB
input_paths:
  - ['ref/ref.v', 'ref/ref.v.boxes']
  - ['net/routed.v', 'ref/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['i_clk']
hints: ['stages']
budget_wall_s: ${EQUIV_WALL:-1800}
max_size: ${EQUIV_MAX_SIZE:-536870912}
threads: ${EQUIV_THREADS:-2}
JOB

cd "$eq_dir" || exit 2
eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
verdict=$(grep -o 'Verdict: [A-Z-]*' eqcheck.log | tail -n 1)
echo "equiv: $top ${verdict:-no verdict} (exit $status)"
exit $status

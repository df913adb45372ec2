#!/usr/bin/env bash
# Routed netlist equivalence
set -euo pipefail

if [ $# -ne 6 ]; then
  echo "usage: $0 TOP SYNTH_DIR ROUTED_NETLIST WORK_DIR WALL_SECONDS THREADS" >&2
  exit 2
fi
top=$1
synth_dir=$2
netlist=$3
work=$4
wall=$5
threads=$6
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# Copy the inputs one folder below the job, as real files
rm -rf "$work"
mkdir -p "$work/in"
cp "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$work/in/"
cp -r "$synth_dir/stages" "$work/in/stages"
cp "$netlist" "$work/in/net.v"

# List the slow-corner cells and the macros
libs=""
for group in SIMPLE AO OA INVBUF SEQ; do
  lib=$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | sort | head -n 1)
  libs="$libs'$lib', "
done
for macro in fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39; do
  libs="$libs'$lib_dir/$macro.lib', "
done

# Write the job: the routed netlist against the reference, macros at their pins
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
threads: $threads
JOB

# Prove, passing on exit 0 alone (2 is no answer)
echo "pnr_equiv: proving the routed $top against its RTL"
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
verdict=$(grep -m 1 'Verdict:' "$work/eqcheck.log" | sed 's/.*Verdict: *//' || true)
echo "pnr_equiv: $top exit $status in $(($(date +%s) - start)) s: ${verdict:-no verdict}"
exit $status

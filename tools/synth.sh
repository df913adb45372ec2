#!/usr/bin/env bash
# Whole-design synthesis
set -euo pipefail

if [ $# -ne 5 ]; then
  echo "usage: $0 TOP FILE_LIST SDC OUT_DIR THREADS" >&2
  exit 2
fi
top=$1
file_list=$2
sdc=$3
out_dir=$4
threads=$5
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# Collect the slow-corner cell libraries, macros last
libs=()
for group in SIMPLE AO OA INVBUF SEQ; do
  libs+=("$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)")
done
for macro in fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64; do
  libs+=("$lib_dir/$macro.lib")
done

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# Synthesize
echo "synth: $top with ${#libs[@]} libraries, $threads threads"
gatesyn --top "$top" "${lib_args[@]}" --sdc "$sdc" --threads "$threads" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity -o "$out_dir/$top.v" -f "$file_list" | tee "$out_dir/synth.log"
echo "synth: netlist in $out_dir/$top.v"

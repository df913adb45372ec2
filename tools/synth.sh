#!/usr/bin/env bash
# Slow-corner synthesis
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

# Synthesize and report
mkdir -p "$out_dir"
echo "synth: $top from $file_list under $sdc"
start=$(date +%s)
gatesyn "$(dirname "$0")/synth.tcl" "$top" "$file_list" "$sdc" "$out_dir" "$threads" 2>&1 |
  tee "$out_dir/synth.log"
echo "synth: $top took $(($(date +%s) - start)) s"
echo "synth: worst path in $out_dir/worst_path.rpt"

#!/usr/bin/env bash
# Layout level synthesis
set -euo pipefail

if [ $# -ne 6 ]; then
  echo "usage: $0 TOP FILE_LIST PARAMETERS SDC OUT_DIR THREADS" >&2
  exit 2
fi
out_dir=$5

# Synthesize, keeping the log
mkdir -p "$out_dir"
rm -rf "$out_dir/stages"
echo "pnr_synth: $1 under $4"
start=$(date +%s)
gatesyn "$(dirname "$0")/pnr_synth.tcl" "$@" 2>&1 | tee "$out_dir/synth.log"

# Fail on a constraint line that synthesis could not apply
if grep -q 'SDC-002' "$out_dir/synth.log"; then
  echo "pnr_synth: $1: a constraint line was not applied (SDC-002 in $out_dir/synth.log)" >&2
  exit 1
fi
for part in "$1.v" ref.v ref.v.boxes stages; do
  if [ ! -e "$out_dir/$part" ]; then
    echo "pnr_synth: $1: $out_dir/$part was not written" >&2
    exit 1
  fi
done
echo "pnr_synth: $1 took $(($(date +%s) - start)) s"

#!/usr/bin/env bash
# Bottom-up layout
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [LEVEL...]" >&2
  exit 2
fi
build=$(realpath -m "$1")
shift
root=$(cd "$(dirname "$0")/.." && pwd)
work=$build
netlists=$build/netlists
platform=asap7
variant=base

# Levels in build order, each with its top module and the levels it places
levels_all="segment stage_rx stage_tx core_tx"
declare -A design=([segment]=dfc_wcam_segment [stage_rx]=dfc_stage [stage_tx]=dfc_stage
  [core_tx]=dfc_core)
declare -A below=([segment]="" [stage_rx]="segment" [stage_tx]="segment" [core_tx]="stage_tx")
declare -A sdc=([segment]=pnr/segment/segment.sdc [stage_rx]=pnr/stage_rx/stage.sdc
  [stage_tx]=pnr/stage_rx/stage.sdc [core_tx]=syn/dfc_top.sdc)
levels=${*:-$levels_all}

: "${OPENROAD_EXE:?the router is not set}"
: "${FLOW_HOME:?FLOW_HOME is not set}"
mkdir -p "$work" "$netlists"

# Run the stock flow on one level; the sub-make must not see our own flags
flow() {
  local level=$1
  shift
  env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u MAKELEVEL \
    DFC_NETLIST_DIR="$netlists" \
    make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/pnr/$level/config.mk" WORK_HOME="$work" "$@"
}

for level in $levels; do
  top=${design[$level]:?unknown level $level}
  results=$work/results/$platform/$level/$variant
  start=$(date +%s)
  echo "pnr: $level ($top) started $(date +%H:%M:%S)"

  # Link the abstracts of the levels below where the parent's BLOCKS looks
  boxes=""
  libs=""
  for child in ${below[$level]}; do
    child_top=${design[$child]}
    child_results=$work/results/$platform/$child/$variant
    if [ ! -f "$child_results/${child_top}.lef" ]; then
      echo "pnr: $level needs the abstract of $child, which is missing" >&2
      exit 1
    fi
    mkdir -p "$work/results/$platform/${level}_${child_top}" "$work/logs/$platform/${level}_${child_top}"
    ln -sfn "$child_results" "$work/results/$platform/${level}_${child_top}/$variant"
    ln -sfn "$work/logs/$platform/$child/$variant" "$work/logs/$platform/${level}_${child_top}/$variant"
    boxes="$boxes $child_top"
    libs="$libs $child_results/${child_top}_WC.lib"
  done

  # Synthesize the level with the blocks below kept as boxes
  if [ -n "${PNR_KEEP_NETLISTS:-}" ] && [ -f "$netlists/$level/$top.v" ]; then
    echo "pnr: keeping the netlist in $netlists/$level"
  else
    echo "pnr: synthesizing $level"
    (cd "$root" && SYNTH_BOXES="$boxes" SYNTH_LIBS="$libs" make --no-print-directory synth \
      TOP="$top" TOP_F="pnr/$level/files.f" SDC="${sdc[$level]}" \
      SYNTH_DIR="$netlists/$level" JOBS=4)
  fi

  # Copy the netlist in, then lay out without redoing synthesis
  echo "pnr: laying out $level"
  flow "$level" clean_all
  flow "$level" synth
  flow "$level" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" generate_abstract

  # The parent's BLOCKS names the one-corner model typ, so point it at the
  # slow corner
  ln -sf "${top}_WC.lib" "$results/${top}_typ.lib"
  echo "pnr: $level done in $(($(date +%s) - start)) s"
done

python3 "$root/pnr/report.py" --work "$work" $levels_all

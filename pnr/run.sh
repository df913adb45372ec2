#!/usr/bin/env bash
# Layout levels
set -uo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [LEVEL...]" >&2
  exit 2
fi
build=$(realpath -m "$1")
shift
root=$(cd "$(dirname "$0")/.." && pwd)
netlists=$build/netlists
platform=asap7
variant=base

: "${OPENROAD_EXE:?the router is not set}"
: "${FLOW_HOME:?FLOW_HOME is not set}"
: "${DFC_PNR_SYNTH:?the level synthesis script is not set}"
: "${DFC_PNR_EQUIV:?the equivalence script is not set}"
mkdir -p "$build" "$netlists"

# Read the level table
declare -A module size utilization parameters
order=""
while read -r level top kind util rest; do
  case "$level" in "" | "#"*) continue ;; esac
  module[$level]=$top
  size[$level]=$kind
  utilization[$level]=$util
  parameters[$level]=$rest
  order="$order $level"
done < "$root/pnr/levels.txt"
levels=${*:-$order}
for level in $levels; do
  if [ -z "${module[$level]:-}" ]; then
    echo "pnr: no level $level in pnr/levels.txt" >&2
    exit 2
  fi
done

# Collect the port budgets of each level from the budget file, if one is given
declare -A budgets
if [ -n "${PNR_BUDGETS:-}" ]; then
  while read -r level direction pattern delay; do
    case "$level" in "" | "#"*) continue ;; esac
    budgets[$level]="${budgets[$level]:-} $direction {$pattern} $delay"
  done < "$PNR_BUDGETS"
fi

# Run the stock flow on one level, without our own make flags
flow() {
  local level=$1
  shift
  env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u MAKELEVEL \
    DFC_NETLIST_DIR="$netlists" DFC_LEVEL="$level" DFC_MODULE="${module[$level]}" \
    DFC_UTILIZATION="${utilization[$level]}" DFC_BUDGETS="${budgets[$level]:-}" \
    make --no-print-directory -C "$build" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/pnr/config.mk" WORK_HOME="$build" "$@"
}

failed=""
for level in $levels; do
  top=${module[$level]}
  results=$build/results/$platform/$level/$variant
  reports=$build/reports/$platform/$level/$variant
  start=$(date +%s)
  echo "pnr: $level ($top, ${size[$level]} size, ${parameters[$level]:-default parameters}) started $(date +%H:%M:%S)"

  # Synthesize the level from the whole RTL with its parameters
  if [ -n "${PNR_KEEP_NETLISTS:-}" ] && [ -f "$netlists/$level/$top.v" ]; then
    echo "pnr: keeping the netlist in $netlists/$level"
  elif ! (cd "$root" && DFC_SDC_BASE="$root/syn/dfc_top.sdc" DFC_MODULE="$top" DFC_BUDGETS="${budgets[$level]:-}" \
    "$DFC_PNR_SYNTH" "$top" rtl/dfc_top.f "${parameters[$level]}" pnr/level.sdc "$netlists/$level" 4); then
    echo "pnr: $level failed in synthesis" >&2
    failed="$failed $level"
    continue
  fi

  # Lay out from the netlist without the flow's own synthesis
  echo "pnr: laying out $level"
  flow "$level" clean_all > /dev/null
  if ! flow "$level" synth || ! flow "$level" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish; then
    echo "pnr: $level failed in the flow" >&2
    failed="$failed $level"
    continue
  fi

  # Prove the routed netlist against the RTL
  mkdir -p "$reports"
  if "$DFC_PNR_EQUIV" "$top" "$netlists/$level" "$results/6_final.v" "$build/equiv/$level" \
    "${PNR_EQUIV_WALL:-3600}" 4; then
    echo "equivalence pass" > "$reports/level_equiv.rpt"
  else
    echo "equivalence fail" > "$reports/level_equiv.rpt"
  fi

  # Drop the level's databases, which fill the disk over a whole run
  if [ -z "${PNR_KEEP_DATABASES:-}" ]; then
    find "$results" "$build/objects/$platform/$level" \( -name '*.odb' -o -name '*.gds' -o -name '*.def' \
      -o -name 'route.guide' \) -type f -delete 2> /dev/null
  fi
  echo "pnr: $level done in $(($(date +%s) - start)) s"
done

if [ -n "$failed" ]; then
  echo "pnr: stopped early in$failed"
fi
python3 "$root/pnr/report.py" --work "$build" --levels "$root/pnr/levels.txt" $levels

#!/usr/bin/env bash
# Lay out one synthesized unit with laypnr under the stock OpenROAD-flow-scripts flow
# Usage: layout.sh UNIT BUILD [FLOW_TARGET]   (FLOW_TARGET defaults to finish)
set -euo pipefail

unit=$1; build=$2; target=${3:-finish}
if [ -z "${FLOW_HOME:-}" ]; then
  echo "layout: FLOW_HOME is not set" >&2
  exit 1
fi
laypnr_exe=$(command -v laypnr) || { echo "layout: laypnr is not on PATH" >&2; exit 1; }
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$root/build/syn/$build/$unit/$unit.v
if [ ! -s "$netlist" ]; then
  echo "layout: no netlist $netlist, run synthesis first" >&2
  exit 1
fi

# Seed the flow's synthesis results so that make starts at the floorplan
work=$root/build/syn/layout/${unit}_$build
results=$work/results/asap7/${unit}_$build/base
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$root/syn/dsg_unit.sdc" "$results/1_2_yosys.sdc"

echo "layout: $unit ($build) to $target in $work"
cd "$work"
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/layout/config.mk" \
  LAYOUT_UNIT="$unit" LAYOUT_BUILD="$build" \
  OPENROAD_EXE="$laypnr_exe" \
  NUM_CORES="$(nproc)" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  "$target"
echo "layout: $unit ($build) reached $target"

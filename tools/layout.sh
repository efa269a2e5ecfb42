#!/usr/bin/env bash
# Lay out one synthesized unit with laypnr under the stock OpenROAD-flow-scripts flow
# Usage: layout.sh UNIT BUILD [FLOW_TARGET]   (FLOW_TARGET defaults to finish)
# UNIT may name a reduced size as tools/synth.sh takes it (dsg_det+engines=2).
# NUM_CORES sets the router's threads (all cores by default).
set -euo pipefail

name=$1; build=$2; target=${3:-finish}
cores=${NUM_CORES:-$(nproc)}
if [ -z "${FLOW_HOME:-}" ]; then
  echo "layout: FLOW_HOME is not set" >&2
  exit 1
fi
laypnr_exe=$(command -v laypnr) || { echo "layout: laypnr is not on PATH" >&2; exit 1; }
root=$(cd "$(dirname "$0")/.." && pwd)
run=$(python3 "$root/syn/unit_config.py" "$name" "$build") || exit 1
IFS=$'\t' read -r unit folder literal <<< "$run"
netlist=$root/build/syn/$build/$folder/$unit.v
if [ ! -s "$netlist" ]; then
  echo "layout: no netlist $netlist, run synthesis first" >&2
  exit 1
fi

# Clear the previous layout of the run, so that no report of an earlier
# attempt outlives a failed one
work=$root/build/syn/layout/${folder}_$build
results=$work/results/asap7/${folder}_$build/base
rm -rf "$work"

# Seed the flow's synthesis results so that make starts at the floorplan
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$root/syn/dsg_unit.sdc" "$results/1_2_yosys.sdc"

# Run the flow, keeping its output in the layout folder
echo "layout: $name ($build) to $target in $work on $cores cores, output in flow.log"
cd "$work"
start=$(date +%s)
if ! make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/layout/config.mk" \
  LAYOUT_UNIT="$unit" LAYOUT_RUN="$folder" LAYOUT_BUILD="$build" \
  OPENROAD_EXE="$laypnr_exe" \
  NUM_CORES="$cores" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  "$target" > flow.log 2>&1; then
  echo "layout: $name ($build) FAILED after $(( $(date +%s) - start )) s, see $work/flow.log" >&2
  tail -5 flow.log >&2
  exit 1
fi
echo "layout: $name ($build) reached $target in $(( $(date +%s) - start )) s"

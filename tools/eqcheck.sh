#!/usr/bin/env bash
# Prove one routed unit equal to its RTL with eqcheck
# Usage: eqcheck.sh UNIT BUILD   (after tools/synth.sh and tools/layout.sh)
# UNIT may name a reduced size as tools/synth.sh takes it (dsg_det+engines=2).
# EQ_WALL_S bounds the proof in seconds (3600 by default).
set -uo pipefail

name=$1; build=$2
wall=${EQ_WALL_S:-3600}
case $build in
  large) config=dsg_pkg::DSG_LARGE ;;
  small) config=dsg_pkg::DSG_SMALL ;;
  *) echo "eqcheck: unknown build $build" >&2; exit 1 ;;
esac
if [ -z "${FLOW_HOME:-}" ]; then
  echo "eqcheck: FLOW_HOME is not set" >&2
  exit 1
fi
for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "eqcheck: $tool is not on PATH" >&2; exit 1; }
done
root=$(cd "$(dirname "$0")/.." && pwd -P)
run=$(python3 "$root/syn/unit_config.py" "$name" "$build") || exit 1
IFS=$'\t' read -r unit folder literal <<< "$run"
synth=$root/build/syn/$build/$folder
design=${folder}_$build
netlist=$root/build/syn/layout/$design/results/asap7/$design/base/6_final.v
for file in "$netlist" "$synth/$unit.v"; do
  if [ ! -s "$file" ]; then
    echo "eqcheck: $name ($build) FAILED, no $file" >&2
    exit 1
  fi
done
if [ ! -d "$synth/stages" ]; then
  echo "eqcheck: $name ($build) FAILED, synthesis wrote no stages into $synth/stages" >&2
  exit 1
fi

# Lay out the job folder with its inputs one folder below
work=$root/build/eq/$design
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$synth/stages" "$work/in/stages"

# Name the slow-corner cells and the RAM macros
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  found=("$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
  if [ ${#found[@]} -ne 1 ] || [ ! -e "${found[0]}" ]; then
    echo "eqcheck: expected one slow-corner library for $group in $lib_dir" >&2
    exit 1
  fi
  cell_libs+=("${found[0]}")
done
macro_libs=("$lib_dir"/fakeram*.lib "$lib_dir"/fakeregfile*.lib)
lib_args=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# Write the reference, with the macros as boxes
parameters=()
if grep -q "dsg_cfg_t CFG" "$root/rtl/$unit.sv"; then
  if [ "$literal" != - ]; then
    config=$literal
  fi
  parameters=(-G "CFG=$config")
fi
cd "$root"
echo "eqcheck: $name ($build) reference"
if ! gatesyn ref --top "$unit" "${parameters[@]}" "${lib_args[@]}" --ignore-assertions \
     -F "rtl/dsg_$build.f" -o "$work/in/ref.v" --findings "$work/findings.txt" \
     > "$work/ref.log" 2>&1; then
  echo "eqcheck: $name ($build) FAILED, no reference, see $work/ref.log" >&2
  tail -5 "$work/ref.log" >&2
  exit 1
fi

# Name the findings that the proof treats as free values
loose=$(grep -c -E "^(x|z|undriven|full_case|parallel_case)\b" "$work/findings.txt")
if [ "$loose" -gt 0 ]; then
  echo "eqcheck: $name ($build) reference has $loose findings of x, z, undriven or case kind, see $work/findings.txt"
fi

# List the clocks that the unit has
clocks=()
for clock in clk host_clk; do
  if grep -q -E "^[[:space:]]*input[[:space:]].*\b$clock\b" "$work/in/net.v"; then
    clocks+=("'$clock'")
  fi
done
if [ ${#clocks[@]} -eq 0 ]; then
  echo "eqcheck: $name ($build) FAILED, no clock port found" >&2
  exit 1
fi
clock_list=$(IFS=,; echo "${clocks[*]}")
liberty_list=$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}")

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [${liberty_list%, }]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [$clock_list]"
  # Two clocks need the control rule off, so crossings and glitches go unchecked here
  if [ ${#clocks[@]} -gt 1 ]; then
    echo "control_rule: off"
  fi
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $wall"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$work/job.yaml"

# Run the proof in the job folder
echo "eqcheck: $name ($build) proof, at most $wall s"
cd "$work"
start=$(date +%s)
eqcheck --config job.yaml > run.log 2>&1
status=$?
elapsed=$(( $(date +%s) - start ))
case $status in
  0) echo "eqcheck: $name ($build) PASSED, equivalent, in $elapsed s" ;;
  1) echo "eqcheck: $name ($build) FAILED, not equivalent, in $elapsed s, see $work/run.log" ;;
  2) echo "eqcheck: $name ($build) FAILED, no answer, in $elapsed s, see $work/run.log" ;;
  *) echo "eqcheck: $name ($build) FAILED, exit $status, in $elapsed s, see $work/run.log" ;;
esac
tail -3 run.log
[ $status -eq 0 ]

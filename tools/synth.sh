#!/usr/bin/env bash
# Synthesize one build with gatesyn, whole and unit by unit
# Usage: synth.sh BUILD [NAME ..]   (BUILD is large or small; NAME is dsg_top or a unit)
# SYNTH_MEMORY_MOCK=1 runs a timing trial with memories cut to one word.
set -uo pipefail

build=$1; shift
case $build in
  large) config=dsg_pkg::DSG_LARGE ;;
  small) config=dsg_pkg::DSG_SMALL ;;
  *) echo "synth: unknown build $build" >&2; exit 1 ;;
esac
if [ -z "${FLOW_HOME:-}" ]; then
  echo "synth: FLOW_HOME is not set" >&2
  exit 1
fi
names=("$@")
if [ ${#names[@]} -eq 0 ]; then
  names=(dsg_top dsg_reset_bridge dsg_regs dsg_dfe dsg_eq dsg_tim dsg_agc dsg_acq
         dsg_sbuf dsg_det dsg_ldpc dsg_fmt dsg_wr)
fi

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/syn/$build
mkdir -p "$out"
cd "$root"

# Run each top in turn and keep its log beside its reports
status=0
for name in "${names[@]}"; do
  sdc=syn/dsg_unit.sdc
  parameters=()
  if [ "$name" = dsg_top ]; then
    sdc=syn/dsg_top.sdc
  elif grep -q "dsg_cfg_t CFG" "rtl/$name.sv"; then
    parameters=("CFG=$config")
  fi
  rm -rf "$out/$name"
  mkdir -p "$out/$name"
  echo "synth: $build $name"
  start=$(date +%s)
  if gatesyn tools/synth.tcl "$name" "rtl/dsg_$build.f" "$sdc" "$out/$name" "${parameters[@]}" \
       > "$out/$name/synth.log" 2>&1; then
    echo "synth: $build $name finished in $(( $(date +%s) - start )) s"
  else
    echo "synth: $build $name FAILED after $(( $(date +%s) - start )) s, see $out/$name/synth.log"
    grep -m5 "ERROR" "$out/$name/synth.log"
    status=1
  fi
done

# Summarize every run of this build, failing on a missed clock or an unmapped memory
python3 tools/synth_summary.py "$out" || status=1
exit $status

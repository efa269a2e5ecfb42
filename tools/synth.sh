#!/usr/bin/env bash
# Synthesize one build with gatesyn, whole and unit by unit
# Usage: synth.sh BUILD [NAME ..]   (BUILD is large or small; NAME is dsg_top or a unit)
# A NAME such as dsg_det+engines=2 takes the unit at a reduced size, with those
# fields of the build's configuration replaced, into a folder of its own.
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
         dsg_sbuf dsg_det dsg_ldpc dsg_fmt dsg_wr dsg_srv dsg_tone_corr)
fi

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/syn/$build
mkdir -p "$out"
cd "$root"

# Run each top in turn and keep its log beside its reports
status=0
for name in "${names[@]}"; do
  if ! run=$(python3 syn/unit_config.py "$name" "$build"); then
    status=1
    continue
  fi
  IFS=$'\t' read -r top folder literal <<< "$run"
  sdc=syn/dsg_unit.sdc
  parameters=()
  if [ "$top" = dsg_top ]; then
    sdc=syn/dsg_top.sdc
  elif ! grep -q "dsg_cfg_t CFG" "rtl/$top.sv"; then
    if [ "$literal" != - ]; then
      echo "synth: $build $name FAILED, $top takes no configuration"
      status=1
      continue
    fi
  elif [ "$literal" != - ]; then
    parameters=("CFG=$literal")
  else
    parameters=("CFG=$config")
  fi
  rm -rf "${out:?}/$folder"
  mkdir -p "$out/$folder"
  echo "synth: $build $name"
  start=$(date +%s)
  if gatesyn tools/synth.tcl "$top" "rtl/dsg_$build.f" "$sdc" "$out/$folder" "${parameters[@]}" \
       > "$out/$folder/synth.log" 2>&1; then
    echo "synth: $build $name finished in $(( $(date +%s) - start )) s"
  else
    echo "synth: $build $name FAILED after $(( $(date +%s) - start )) s, see $out/$folder/synth.log"
    grep -m5 "ERROR" "$out/$folder/synth.log"
    status=1
  fi
done

# Summarize every run of this build, failing on a missed clock or an unmapped memory
python3 tools/synth_summary.py "$out" || status=1
exit $status

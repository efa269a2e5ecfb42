#!/usr/bin/env bash
# Simulate a netlist from X in poppy with the ASAP7 cell models
# Usage: gatesim.sh x NETLIST TOP OUT_DIR [OUTPUTS]   (OUTPUTS comma separated, all by default)
#        gatesim.sh top NETLIST OUT_DIR VECTOR_DIR [PLUSARGS ..]   (tb_top; GATE_BUILD large or small, small by default)
set -uo pipefail

mode=$1; shift
if [ -z "${FLOW_HOME:-}" ]; then
  echo "gatesim: FLOW_HOME is not set" >&2
  exit 1
fi
command -v poppy > /dev/null || { echo "gatesim: poppy is not on PATH" >&2; exit 1; }
root=$(cd "$(dirname "$0")/.." && pwd)
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" "$root"/rtl/asap7/*.sv)
if [ ${#models[@]} -lt 6 ]; then
  echo "gatesim: ASAP7 cell models not found in $cells" >&2
  exit 1
fi

# Judge a run by its exit and its closing line
judge() {
  local status=$1 log=$2 name=$3
  if [ "$status" -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "gatesim: $name PASSED"
    return 0
  fi
  echo "gatesim: $name FAILED (exit $status), see $log"
  grep -m10 -E "tb_x:|shadow:|ERROR|TEST FAILED" "$log"
  return 1
}

case $mode in
  x)
    netlist=$(realpath -m "$1"); top=$2; out=$(realpath -m "$3"); outputs=${4:-}
    if [ ! -s "$netlist" ]; then
      echo "gatesim: no netlist $netlist" >&2
      exit 1
    fi
    mkdir -p "$out"
    python3 "$root/dv/gate/x_bench.py" --netlist "$netlist" --top "$top" --check "$outputs" \
      --out "$out/tb_x_$top.sv" || exit 1
    echo "gatesim: $top from X, log in $out/x.log"
    cd "$out"
    poppy sim "${models[@]}" "$netlist" "tb_x_$top.sv" --top "tb_x_$top" -nospecify --seed 1 \
      > x.log 2>&1
    judge $? x.log "$top from X"
    ;;
  top)
    netlist=$(realpath -m "$1"); out=$(realpath -m "$2"); vectors=$(realpath -m "$3"); shift 3
    build=${GATE_BUILD:-small}
    case $build in
      large|small) ;;
      *) echo "gatesim: unknown build $build" >&2; exit 1 ;;
    esac
    if [ ! -s "$netlist" ]; then
      echo "gatesim: no netlist $netlist" >&2
      exit 1
    fi
    mkdir -p "$out"

    # Rename the netlist and the RTL top so that the shadow takes the name dsg_top
    sed -E 's/^module[[:space:]]+dsg_top([[:space:](]|$)/module dsg_top_gates\1/' "$netlist" > "$out/dsg_top_gates.v"
    sed -E 's/^module[[:space:]]+dsg_top([[:space:]]|$)/module dsg_top_rtl\1/' "$root/rtl/dsg_top.sv" > "$out/dsg_top_rtl.sv"
    grep -q "^module dsg_top_gates" "$out/dsg_top_gates.v" || { echo "gatesim: no dsg_top in $netlist" >&2; exit 1; }
    grep -q "^module dsg_top_rtl" "$out/dsg_top_rtl.sv" || { echo "gatesim: cannot rename the RTL top" >&2; exit 1; }

    # List the models, the netlist, the RTL shadow and the testbench
    {
      echo "+incdir+$root/dv/tb"
      printf '%s\n' "${models[@]}"
      echo "$out/dsg_top_gates.v"
      while read -r line; do
        case $line in
          ""|//*) ;;
          +*) echo "$line" ;;
          dsg_top.sv) echo "$out/dsg_top_rtl.sv" ;;
          *) echo "$root/rtl/$line" ;;
        esac
      done < "$root/rtl/dsg_$build.f"
      echo "$root/dv/gate/dsg_top_shadow.sv"
      for file in dsg_fe_model.sv dsg_axis_sink.sv dsg_axis_source.sv dsg_host_edge_check.sv dsg_top_harness.sv \
        tb_top.sv; do
        echo "$root/dv/tb/$file"
      done
    } > "$out/gate_top.f"
    echo "gatesim: tb_top on the $build netlist of dsg_top, log in $out/top.log"
    cd "$out"
    poppy sim -f gate_top.f --top tb_top -nospecify --seed 1 "+vec=$vectors" "$@" > top.log 2>&1
    judge $? top.log "tb_top on the netlist"
    ;;
  *)
    echo "gatesim: unknown mode $mode" >&2
    exit 1
    ;;
esac

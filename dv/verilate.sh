#!/usr/bin/env bash
# Build and run one testbench in Verilator.
# Usage: verilate.sh BUILD_DIR TOP SEED FILELIST [PLUSARGS...]
# COVERAGE=1 adds line and branch coverage; RANDOM_STATE=1 starts flops from random values.
# VERILATOR_OBJ=DIR builds into DIR, and VERILATOR_STEP=build or run does only that step.
# VERILATOR_OPT_FAST sets the C++ optimization of the model's code, -O1 unless given.
set -euo pipefail
build=$1; top=$2; seed=$3; filelist=$4; shift 4
mkdir -p "$build"
obj=${VERILATOR_OBJ:-$build/obj_$top}
step=${VERILATOR_STEP:-both}
filelist=$(cd "$(dirname "$filelist")" && pwd)/$(basename "$filelist")
opts=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique
      -O2 --output-split 5000 --output-split-cfuncs 500 --output-split-ctrace 500 -MAKEFLAGS "OPT_FAST=${VERILATOR_OPT_FAST:--O1} OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j "${VERILATOR_JOBS:-$(nproc)}" -Mdir "$obj" --top-module "$top")
if [ "${COVERAGE:-0}" = 1 ]; then
  opts+=(--coverage-line --coverage-user)
fi
# Share compiled objects between testbenches when ccache is present
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-$(cd "$build/.." && pwd)/ccache}"
fi
if [ "$step" != run ]; then
  echo "verilator: building $top"
  verilator "${opts[@]}" -F "$filelist" > "$build/verilate_$top.log" 2>&1 || { tail -40 "$build/verilate_$top.log"; exit 1; }
  if [ "$step" = build ]; then
    exit 0
  fi
fi
run=(+verilator+seed+"$seed")
if [ "${RANDOM_STATE:-0}" = 1 ]; then
  run+=(+verilator+rand+reset+2)
fi
cd "$build"
echo "verilator: running $top seed $seed"
exec "$obj/V$top" "${run[@]}" "$@"

#!/usr/bin/env bash
# Compile and run one testbench in the simulator (poppy).
# Usage: sim.sh BUILD_DIR TOP SEED FILELIST [PLUSARGS...]
# RANDOM_STATE_MODULE=name starts that module's flops from random values.
# SIM_CACHE=DIR keeps the compiled design in DIR for a later run of the same bench.
set -euo pipefail
build=$1; top=$2; seed=$3; filelist=$4; shift 4
mkdir -p "$build"
filelist=$(cd "$(dirname "$filelist")" && pwd)/$(basename "$filelist")
opts=()
if [ -n "${RANDOM_STATE_MODULE:-}" ]; then
  opts+=(--two-state="random:$seed" --two-state-module "$RANDOM_STATE_MODULE")
fi
if [ -n "${SIM_CACHE:-}" ]; then
  opts+=(--cache "$SIM_CACHE")
fi
cd "$build"
echo "simulator: poppy sim $top seed $seed"
exec poppy sim -F "$filelist" --top "$top" --seed "$seed" "${opts[@]}" "$@"

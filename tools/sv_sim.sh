#!/usr/bin/env bash
# =============================================================================
# sv_sim.sh : run a self-checking SystemVerilog testbench on the simulator
# =============================================================================
set -u
filelist=$1
top=$2
build=$3
seed=${4:-1}
root=$(pwd)
mkdir -p "$build"
cd "$build"
poppy sim -F "$root/$filelist" -I "$root/rtl/include" --top "$top" --timescale 1ns/1ps --seed "$seed" \
    > sim.log 2>&1
rc=$?
cd "$root"
python3 dv/lib/check_results.py --suite "$top" --log "$build/sim.log" --exit-code "$rc" --plain

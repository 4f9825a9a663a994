#!/usr/bin/env bash
# =============================================================================
# netlist_sim.sh : cocotb tests on a gate netlist, from an unknown start
# =============================================================================
# usage: netlist_sim.sh NETLIST TOP TEST_DIR MODULE OUT [SEED]
set -u

root=$(pwd)
netlist=$(cd "$(dirname "$1")" && pwd)/$(basename "$1")
top=$2
tests=$root/$3
module=$4
out=$5
seed=${6:-1}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out/results.xml" "$out/sim.log" "$out/files.f" "$out/summary.txt"

fail() {
    { echo "test $module"; echo "result failed"; echo "reason $1"; } > "$out/summary.txt"
    echo "netlist sim: $1" >&2
    exit 1
}

[ -s "$netlist" ] || fail "no netlist $netlist"
[ -f "$tests/$module.py" ] || fail "no test $tests/$module.py"
ls "$cells"/*RVT*.v > /dev/null 2>&1 || fail "no cell models in $cells"

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# RVT cell models, the physical-only cells as empty modules, and the team's
# own fakeram models in place of the macros
{
    echo "$netlist"
    ls "$cells"/*RVT*.v
    echo "$cells/empty.v"
    ls "$root"/rtl/common/asap7/*.v
} > "$out/files.f"

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
vpi=$(cocotb-config --lib-name-path vpi icarus)
export COCOTB_TEST_MODULES="$module"
export COCOTB_TOPLEVEL="$top"
export COCOTB_RESULTS_FILE="$out/results.xml"
export COCOTB_RANDOM_SEED="$seed"
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH="$tests:$root/dv/lib:$root/dv/model${PYTHONPATH:+:$PYTHONPATH}"
export TM_BUILD_DIR="$out"

# four states throughout: every register and memory starts unknown
cd "$out"
poppy sim -f "$out/files.f" --top "$top" --timescale 1ns/1ps -nospecify \
    -vpi "$vpi" > "$out/sim.log" 2>&1
rc=$?
cd "$root"
python3 dv/lib/check_results.py --suite "netlist.$module" --results "$out/results.xml" \
    --log "$out/sim.log" --exit-code "$rc" || fail "tests of $module failed, see $out/sim.log"
{ echo "test $module"; echo "result passed"; } > "$out/summary.txt"

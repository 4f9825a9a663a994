#!/usr/bin/env bash
# =============================================================================
# cocotb_sim.sh : run one cocotb suite on the simulator
# =============================================================================
set -u
suite=$1
build=$2
seed=${3:-1}

# suite.cfg sets TOP, FILELISTS, MODULES and optionally DEFINES
TOP=""; FILELISTS=""; MODULES=""; DEFINES=""; PLUSARGS=""
. "$suite/suite.cfg"

root=$(pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml" "$build/sim.log" "$build/exit_code"

args=()
for f in $FILELISTS; do args+=(-F "$root/$f"); done
for d in $DEFINES; do args+=(-D "$d"); done
for p in $PLUSARGS; do args+=("$p"); done

vpi=$(cocotb-config --lib-name-path vpi icarus)
export COCOTB_TEST_MODULES="$MODULES"
export COCOTB_TOPLEVEL="$TOP"
export COCOTB_RESULTS_FILE="$build/results.xml"
export COCOTB_RANDOM_SEED="$seed"
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH="$root/$suite:$root/dv/lib:$root/dv/model${PYTHONPATH:+:$PYTHONPATH}"
export TM_BUILD_DIR="$build"

# cycle watchdog: simulated time limit in ns, when given
limit=()
if [ -n "${TM_SIM_LIMIT_NS:-}" ]; then limit=(-timeout "$((TM_SIM_LIMIT_NS * 1000))"); fi

cd "$build"
poppy sim "${args[@]}" -I "$root/rtl/include" --top "$TOP" --timescale 1ns/1ps \
    --two-state=random:"$seed" --two-state-module "$TOP" "${limit[@]}" \
    -vpi "$vpi" > "$build/sim.log" 2>&1
rc=$?
echo "$rc" > "$build/exit_code"
cd "$root"
python3 dv/lib/check_results.py --suite "$(basename "$suite")" --suite-dir "$suite" --results "$build/results.xml" \
    --log "$build/sim.log" --exit-code "$rc" --known dv/known_issues.txt

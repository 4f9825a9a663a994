#!/usr/bin/env bash
# =============================================================================
# verilator_sim.sh : run one cocotb suite on Verilator with coverage
# =============================================================================
set -u
suite=$1
build=$2
seed=${3:-1}
models=${TM_VERILATOR_MODELS:-build/coverage/model}

TOP=""; FILELISTS=""; MODULES=""; DEFINES=""; PLUSARGS=""
. "$suite/suite.cfg"

root=$(pwd)
mkdir -p "$build" "$models"
build=$(cd "$build" && pwd)
models=$(cd "$models" && pwd)
rm -f "$build/results.xml" "$build/sim.log" "$build/coverage.dat"

args=()
for f in $FILELISTS; do args+=(-F "$root/$f"); done
for d in $DEFINES; do args+=(-D"$d"); done

# suites with the same top, file lists and defines share one model
key=$(printf '%s|%s|%s' "$TOP" "$FILELISTS" "$DEFINES" | md5sum | cut -c1-12)
mdir="$models/$TOP-$key"
libs=$(cocotb-config --lib-dir)

# one build at a time per model, again when a source or file list is newer;
# X values become random two-state values fixed by the seed at run time
(
    flock 9
    newer=$(find "$root/rtl" "$root/dv/checkers" "$root/$suite" -newer "$mdir/Vtop" \
        \( -name '*.*v' -o -name '*.f' \) -print -quit 2>/dev/null)
    if [ ! -x "$mdir/Vtop" ] || [ -n "$newer" ]; then
        rm -rf "$mdir"
        verilator --cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop -Mdir "$mdir" \
            --top-module "$TOP" --timescale 1ns/1ps --assert \
            --coverage-line --coverage-user -x-assign unique -x-initial unique \
            -Wno-fatal -Wno-lint -Wno-style -I"$root/rtl/include" "${args[@]}" \
            -LDFLAGS "-Wl,-rpath,$libs -L$libs -lcocotbvpi_verilator" \
            "$(cocotb-config --share)/lib/verilator/verilator.cpp" > "$mdir.log" 2>&1 &&
        make -s -j "${TM_BUILD_JOBS:-2}" -C "$mdir" -f Vtop.mk >> "$mdir.log" 2>&1
    fi
) 9> "$mdir.lock"
if [ ! -x "$mdir/Vtop" ]; then
    cp "$mdir.log" "$build/sim.log" 2>/dev/null
    echo "Error: Verilator build of $TOP failed, see $mdir.log" >> "$build/sim.log"
    python3 dv/lib/check_results.py --suite "$(basename "$suite")" --results "$build/results.xml" \
        --log "$build/sim.log" --exit-code 1
    exit 1
fi

export COCOTB_TEST_MODULES="$MODULES"
export COCOTB_TOPLEVEL="$TOP"
export COCOTB_RESULTS_FILE="$build/results.xml"
export COCOTB_RANDOM_SEED="$seed"
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH="$root/$suite:$root/dv/lib:$root/dv/model${PYTHONPATH:+:$PYTHONPATH}"
export TM_BUILD_DIR="$build"

# a hung run fails at the wall-clock limit instead of holding the target
cd "$build"
timeout "${TM_SIM_TIMEOUT:-1800}" "$mdir/Vtop" $PLUSARGS +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$build/coverage.dat" > "$build/sim.log" 2>&1
rc=$?
cd "$root"
if [ ! -s "$build/coverage.dat" ]; then
    echo "Error: no coverage data written" >> "$build/sim.log"
fi
python3 dv/lib/check_results.py --suite "$(basename "$suite")" --results "$build/results.xml" \
    --log "$build/sim.log" --exit-code "$rc" --known dv/known_issues.txt

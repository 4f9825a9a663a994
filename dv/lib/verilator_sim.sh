#!/usr/bin/env bash
# =============================================================================
# verilator_sim.sh : run one cocotb suite on Verilator with coverage
# =============================================================================
# usage: verilator_sim.sh [--key | --build] SUITE [BUILD [SEED]]
set -u
mode=run
case ${1:-} in
    --key|--build) mode=${1#--}; shift ;;
esac
suite=$1
build=${2:-}
seed=${3:-1}
models=${TM_VERILATOR_MODELS:-build/coverage/model}

TOP=""; FILELISTS=""; MODULES=""; DEFINES=""; PLUSARGS=""
. "$suite/suite.cfg"

# suites with the same top, file lists and defines share one model
key=$(printf '%s|%s|%s' "$TOP" "$FILELISTS" "$DEFINES" | md5sum | cut -c1-12)
if [ "$mode" = key ]; then
    echo "$TOP-$key"
    exit 0
fi

root=$(pwd)
mkdir -p "$models"
models=$(cd "$models" && pwd)
mdir="$models/$TOP-$key"
libs=$(cocotb-config --lib-dir)

args=()
for f in $FILELISTS; do args+=(-F "$root/$f"); done
for d in $DEFINES; do args+=(-D"$d"); done

# Under make -j the C++ build joins make's jobserver, so it takes every free
# job slot; alone it runs TM_BUILD_JOBS compilers. The model is compiled at
# -O1 instead of Verilator's -Os, which took ten times as long on the top
# for the same run time and the same coverage counts.
build_jobs=(-j "${TM_BUILD_JOBS:-2}")
case " ${MAKEFLAGS:-} " in
    *" --jobserver-auth="*) build_jobs=() ;;
esac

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
        make -s "${build_jobs[@]}" -C "$mdir" -f Vtop.mk OPT_FAST=-O1 >> "$mdir.log" 2>&1
    fi
) 9> "$mdir.lock"
if [ "$mode" = build ]; then
    [ -x "$mdir/Vtop" ] || { echo "Verilator build of $TOP failed, see $mdir.log"; tail -n 20 "$mdir.log"; exit 1; }
    exit 0
fi

mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml" "$build/sim.log" "$build/coverage.dat" "$build/exit_code"
if [ ! -x "$mdir/Vtop" ]; then
    cp "$mdir.log" "$build/sim.log" 2>/dev/null
    echo "Error: Verilator build of $TOP failed, see $mdir.log" >> "$build/sim.log"
    echo 1 > "$build/exit_code"
    python3 dv/lib/check_results.py --suite "$(basename "$suite")" --suite-dir "$suite" --results "$build/results.xml" \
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
echo "$rc" > "$build/exit_code"
cd "$root"
if [ ! -s "$build/coverage.dat" ]; then
    echo "Error: no coverage data written" >> "$build/sim.log"
fi
python3 dv/lib/check_results.py --suite "$(basename "$suite")" --suite-dir "$suite" --results "$build/results.xml" \
    --log "$build/sim.log" --exit-code "$rc" --known dv/known_issues.txt

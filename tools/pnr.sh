#!/usr/bin/env bash
# =============================================================================
# pnr.sh : synthesis, then the ORFS layout flow on laypnr
# =============================================================================
# usage: pnr.sh UNIT OUT [VARIANT [-G PARAMETER=VALUE | -D MACRO=VALUE]..]
set -u

root=$(pwd)
unit=$1
out=$2
variant=${3:-full}
shift $(( $# < 3 ? $# : 3 ))
parameters=""
defines=""
while [ $# -ge 2 ]; do
    case $1 in
        -G) parameters="$parameters $2" ;;
        -D) defines="$defines $2" ;;
        *)  echo "pnr $unit: unknown setting $1" >&2; exit 2 ;;
    esac
    shift 2
done
[ $# -eq 0 ] || { echo "pnr $unit: setting $1 has no value" >&2; exit 2; }

mkdir -p "$out"
out=$(cd "$out" && pwd)

# Nothing of an earlier layout, its proof or its figures may stand for this
# one, and every report read below must be newer than the stamp.
rm -rf "$out/equiv" "$out/flow" "$out/summary.txt" "$out/flow.log"
touch "$out/started"

log=$out/flow.log
cores=${NUM_CORES:-3}

fail() {
    { echo "unit $unit"; echo "variant $variant"; echo "result failed"; echo "reason $1"; } > "$out/summary.txt"
    echo "pnr $unit ($variant): failed ($1)" >&2
    exit 1
}

flow_home=${FLOW_HOME:-}
[ -n "$flow_home" ] || fail "FLOW_HOME is not set"
laypnr=$(command -v laypnr) || fail "laypnr not found"

# -----------------------------------------------------------------------------
# Synthesis, with stages for the equivalence check
# -----------------------------------------------------------------------------
SYNTH_PARAMETERS="$parameters" SYNTH_EXTRA_DEFINES="$defines" SYNTH_THREADS=$cores \
    bash tools/synth.sh unit "rtl/$unit.f" "$unit" "$out/syn" || {
    # a setup miss in synthesis still goes to layout, which times it again
    grep -q '^result violated' "$out/syn/summary.txt" 2>/dev/null ||
        fail "synthesis failed: $(sed -n 's/^reason //p' "$out/syn/summary.txt" 2>/dev/null | head -n 1)"
}
netlist=$out/syn/$unit.v
[ -s "$netlist" ] || fail "no netlist"

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The flow runs in its own folder so that its relative paths stay inside.
echo "pnr $unit ($variant): layout, log in $log" >&2
(
    cd "$out" &&
    make -f "$flow_home/Makefile" \
        DESIGN_CONFIG="$root/syn/pnr/config.mk" \
        DESIGN_NAME="$unit" \
        FLOW_VARIANT="$variant" \
        SYNTH_NETLIST_FILES="$netlist" \
        OPENROAD_EXE="$laypnr" \
        NUM_CORES="$cores" \
        WORK_HOME="$out/flow" \
        finish
) > "$log" 2>&1
status=$?

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
python3 syn/pnr/read_reports.py --flow "$out/flow" --unit "$unit" --variant "$variant" \
    --flow-status $status --since "$out/started" --synthesis "$out/syn/summary.txt" --summary "$out/summary.txt"

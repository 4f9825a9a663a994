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

# A proof of the previous layout must not be reported for this one.
rm -rf "$out/equiv"

log=$out/flow.log
cores=${NUM_CORES:-3}
flow_home=${FLOW_HOME:?FLOW_HOME is not set}
laypnr=$(command -v laypnr) || { echo "pnr $unit: laypnr not found" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Synthesis, with stages for the equivalence check
# -----------------------------------------------------------------------------
SYNTH_PARAMETERS="$parameters" SYNTH_EXTRA_DEFINES="$defines" SYNTH_THREADS=$cores \
    bash tools/synth.sh unit "rtl/$unit.f" "$unit" "$out/syn" || {
    # a setup miss in synthesis still goes to layout, which times it again
    grep -q '^result violated' "$out/syn/summary.txt" 2>/dev/null || exit 1
}
netlist=$out/syn/$unit.v
[ -s "$netlist" ] || { echo "pnr $unit: no netlist" >&2; exit 1; }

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
    --flow-status $status --summary "$out/summary.txt"

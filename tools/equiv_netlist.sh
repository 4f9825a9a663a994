#!/usr/bin/env bash
# =============================================================================
# equiv_netlist.sh : equivalence of a routed netlist to its RTL
# =============================================================================
# usage: equiv_netlist.sh UNIT PNR_DIR [VARIANT]
set -u

root=$(pwd)
unit=$1
pnr=$(cd "$2" && pwd) || exit 1
variant=${3:-full}
platform=${PLATFORM_DIR:-${FLOW_HOME:-}/platforms/asap7}
threads=${NUM_CORES:-3}
wall=${EQUIV_WALL_S:-3600}
reset_cycles=${EQUIV_RESET_CYCLES:-}

syn=$pnr/syn
netlist=$pnr/flow/results/asap7/$unit/$variant/6_final.v
work=$pnr/equiv
summary=$work/summary.txt

fail() {
    mkdir -p "$work"
    { echo "unit $unit"; echo "result failed"; echo "reason $1"; } > "$summary"
    echo "equiv $unit: FAILED ($1)" >&2
    exit 1
}

[ -s "$netlist" ] || fail "no routed netlist"
[ -s "$syn/sources.f" ] || fail "no source list of the synthesis run"
[ -f "$pnr/started" ] && [ "$netlist" -nt "$pnr/started" ] || fail "routed netlist older than its layout run"
[ "$netlist" -nt "$syn/sources.f" ] || fail "routed netlist older than its synthesis"
[ -d "$syn/stages" ] || fail "no synthesis stages"
[ -d "$platform" ] || fail "platform folder not found"

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# Standard cells of the slow corner, and the macros the build used; the
# checker gets unpacked copies.
rm -rf "$work"
mkdir -p "$work/lib" "$work/ref" "$work/net"
lib_dir=$platform/lib/NLDM
libs=()
for f in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib; do
    [ -f "$f" ] || fail "library $f not found"
    name=$(basename "$f" .gz)
    case "$f" in
        *.gz) gunzip -c "$f" > "$work/lib/$name" ;;
        *)    cp "$f" "$work/lib/$name" ;;
    esac
    libs+=("lib/$name")
done
while read -r name count; do
    [ -f "$lib_dir/$name.lib" ] || fail "no Liberty file for $name"
    cp "$lib_dir/$name.lib" "$work/lib/"
    libs+=("lib/$name.lib")
done < "$syn/macros.txt"

# -----------------------------------------------------------------------------
# Reference, netlist and hints
# -----------------------------------------------------------------------------
lib_args=()
for f in "${libs[@]}"; do lib_args+=(--lib "$work/$f"); done
gatesyn ref --top "$unit" "${lib_args[@]}" --findings "$work/ref/findings.txt" \
    -o "$work/ref/ref.v" -f "$syn/sources.f" > "$work/ref.log" 2>&1 || fail "reference not written"
[ -f "$work/ref/ref.v.boxes" ] || : > "$work/ref/ref.v.boxes"

cp "$netlist" "$work/net/$unit.v"
cp -r "$syn/stages" "$work/st"

# an x in the reference may take any value only where the findings name one
golden_x=free
grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/ref/findings.txt" && golden_x=dont_care

# With EQUIV_RESET_CYCLES set, rst is held that many ticks before the compare,
# so the claim covers only the states after a reset.
reset_keys=""
if [ -n "$reset_cycles" ]; then
    case $reset_cycles in
        *[!0-9]*|0) fail "EQUIV_RESET_CYCLES must be a positive count" ;;
    esac
    reset_keys="reset: {rst: 1}
reset_cycles: $reset_cycles"
fi

quoted() {
    local list="" f
    for f in "$@"; do list="$list${list:+, }'$f'"; done
    echo "[$list]"
}

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['ref/ref.v', 'ref/ref.v.boxes']
  - ['net/$unit.v', 'ref/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: $(quoted "${libs[@]}")
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['st']
threads: $threads
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
[ -z "$reset_keys" ] || echo "$reset_keys" >> "$work/job.yaml"

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
( cd "$work" && eqcheck --config job.yaml ) > "$work/run.log" 2>&1
status=$?
case $status in
    0) result=equivalent ;;
    1) result="not equivalent" ;;
    2) result="no answer" ;;
    *) result="refused or not run" ;;
esac
{
    echo "unit $unit"
    echo "golden_x $golden_x"
    echo "reset_cycles ${reset_cycles:-none}"
    echo "exit $status"
    echo "result $result"
} > "$summary"
echo "equiv $unit: $result (exit $status), see $work" >&2
[ $status -eq 0 ]

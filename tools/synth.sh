#!/usr/bin/env bash
# =============================================================================
# synth.sh : slow-corner synthesis of shipped builds, with summary table
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(pwd)
platform=${PLATFORM_DIR:-${FLOW_HOME:-}/platforms/asap7}
threads=${SYNTH_THREADS:-4}
effort=${SYNTH_EFFORT:-medium}
sdc=${SYNTH_SDC:-$root/syn/constraints.sdc}

# -----------------------------------------------------------------------------
# Platform settings
# -----------------------------------------------------------------------------
# Library, LEF and dont-use lists are read from the platform's own config.mk,
# so that synthesis sees the same corner files as the layout flow.
platform_var() {
    make -s --no-print-directory -f - PLATFORM_DIR="$platform" <<EOF
include $platform/config.mk
print: ; @echo \$($1)
EOF
}

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
# Sources of a list, with nested lists expanded. The macro simulation models
# are left out because the macros come from their Liberty files.
sources=()
includes=()
defines=()
read_list() {
    local list=$1
    local dir
    dir=$(cd "$(dirname "$list")" && pwd)
    local line word
    while read -r line || [ -n "$line" ]; do
        line=${line%%//*}
        line=$(echo "$line" | xargs)
        [ -z "$line" ] && continue
        case "$line" in
            -F\ *|-f\ *)  read_list "$dir/${line#-? }" ;;
            +incdir+*)    word=${line#+incdir+}; includes+=("$dir/${word%+}") ;;
            -I*)          word=${line#-I}; includes+=("$dir/$(echo "$word" | xargs)") ;;
            +define+*)    word=${line#+define+}; defines+=("${word%+}") ;;
            -D*)          word=${line#-D}; defines+=("$(echo "$word" | xargs)") ;;
            */asap7/*)    ;;
            *)            sources+=("$dir/$line") ;;
        esac
    done < "$list"
}

# -----------------------------------------------------------------------------
# One build
# -----------------------------------------------------------------------------
summary_field() {
    sed -n "s/^$2 //p" "$1" | head -n 1
}

run_unit() {
    local list=$1 top=$2 out=$3
    mkdir -p "$out"
    out=$(cd "$out" && pwd)
    rm -rf "$out"/*.txt "$out"/*.log "$out"/*.v "$out"/stages "$out"/src
    local summary=$out/summary.txt
    local log=$out/synth.log
    echo "top $top" > "$summary"

    fail() {
        echo "reason $1" >> "$summary"
        echo "result failed" >> "$summary"
        echo "synth $top: FAILED ($1), see $out" >&2
        return 1
    }

    [ -d "$platform" ] || { fail "platform folder not found"; return 1; }
    [ -f "$list" ] || { fail "file list $list not found"; return 1; }
    [ -f "$sdc" ] || { fail "constraints $sdc not found"; return 1; }

    local libs lib_dir tech_lef sc_lef dont_use
    libs=$(platform_var WC_NLDM_LIB_FILES)
    lib_dir=$(platform_var LIB_DIR)
    tech_lef=$(platform_var TECH_LEF)
    sc_lef=$(platform_var SC_LEF)
    dont_use=$(platform_var DONT_USE_CELLS)
    [ -n "$libs" ] || { fail "no slow-corner libraries in the platform config"; return 1; }
    local f
    for f in $libs $tech_lef $sc_lef; do
        [ -f "$f" ] || { fail "platform file $f not found"; return 1; }
    done

    sources=(); includes=("$root/rtl/include"); defines=(TM_ASAP7_MACROS ${SYNTH_EXTRA_DEFINES:-})
    read_list "$list"
    [ ${#sources[@]} -gt 0 ] || { fail "no sources in $list"; return 1; }

    # copy of the sources and their list, so that the equivalence reference
    # is built from the RTL of this netlist
    local copy=$out/src relative
    rm -rf "$copy"
    for f in "${sources[@]}" "${includes[@]}"; do
        relative=${f#"$root"/}
        mkdir -p "$copy/$(dirname "$relative")"
        cp -r "$f" "$copy/$relative"
    done
    {
        for f in "${includes[@]}"; do echo "-I $copy/${f#"$root"/}"; done
        for f in "${defines[@]}"; do echo "-D $f"; done
        for f in ${SYNTH_PARAMETERS:-}; do echo "-G $f"; done
        for f in "${sources[@]}"; do echo "$copy/${f#"$root"/}"; done
    } > "$out/sources.f"

    # macros used: elaborate against every macro library of the platform
    local all_macro_libs=() define_args=() include_args=()
    for f in "$lib_dir"/fakeram*.lib "$lib_dir"/fakeregfile*.lib; do
        [ -f "$f" ] && all_macro_libs+=(--lib "$f")
    done
    for f in "${defines[@]}"; do define_args+=(-D "$f"); done
    for f in "${includes[@]}"; do include_args+=(-I "$f"); done
    local parameter_args=()
    for f in ${SYNTH_PARAMETERS:-}; do parameter_args+=(-G "$f"); done
    if ! gatesyn elab --top "$top" "${all_macro_libs[@]}" "${include_args[@]}" "${define_args[@]}" "${parameter_args[@]}" \
            -o "$out/elab.v" "${sources[@]}" > "$out/elab.log" 2>&1; then
        fail "elaboration failed"; return 1
    fi
    grep -oE '^[[:space:]]*(fakeram|fakeregfile)[A-Za-z0-9_]*' "$out/elab.v" \
        | sort | uniq -c | awk '{print $2, $1}' > "$out/macros.txt"
    local macro_libs=() macro_lefs=() macro name count macro_list=""
    while read -r name count; do
        [ -f "$lib_dir/$name.lib" ] || { fail "no Liberty file for $name"; return 1; }
        [ -f "$platform/lef/$name.lef" ] || { fail "no LEF file for $name"; return 1; }
        macro_libs+=("$lib_dir/$name.lib")
        macro_lefs+=("$platform/lef/$name.lef")
        macro_list="$macro_list $name:$count"
    done < "$out/macros.txt"
    rm -f "$out/elab.v"

    # synthesis
    # DESIGN_NAME is the layout flow's variable, and the constraints choose
    # their port budgets by it.
    DESIGN_NAME=$top SYNTH_TOP=$top SYNTH_OUT=$out SYNTH_SDC=$sdc SYNTH_THREADS=$threads SYNTH_EFFORT=$effort \
    SYNTH_LIBS="$libs" SYNTH_MACRO_LIBS="${macro_libs[*]}" \
    SYNTH_LEFS="$tech_lef $sc_lef ${macro_lefs[*]}" SYNTH_DONT_USE="$dont_use" \
    SYNTH_INCLUDES="${includes[*]}" SYNTH_DEFINES="${defines[*]}" SYNTH_SOURCES="${sources[*]}" \
        gatesyn "$here/synth.tcl" > "$log" 2>&1
    local rc=$?
    [ $rc -eq 0 ] || { fail "synthesis exited with $rc"; return 1; }
    grep -q 'ERROR' "$log" && { fail "error in the log"; return 1; }
    grep -q 'SDC-00[0-9]' "$log" && { fail "a constraint was not applied (SDC warning)"; return 1; }
    [ -s "$out/$top.v" ] || { fail "no netlist written"; return 1; }

    # results
    local cells registers area slack start end estimate register_slack violations
    cells=$(summary_field "$out/results.txt" cells)
    registers=$(summary_field "$out/results.txt" registers)
    area=$(summary_field "$out/results.txt" area)
    slack=$(summary_field "$out/results.txt" "worst slack")
    start=$(sed -n 's/^Startpoint \([^,]*\),.*/\1/p' "$out/worst_path.txt" | head -n 1)
    end=$(sed -n 's/^Endpoint \([^,]*\),.*/\1/p' "$out/worst_path.txt" | head -n 1)
    register_slack=$(sed -n 's/^Endpoint .*, slack \([-0-9.]*\), from .*/\1/p' "$out/register_endpoints.txt" | head -n 1)
    violations=$(grep -c '^Endpoint' "$out/violations.txt" 2>/dev/null)
    estimate=$(sed -n 's/.*FLOW-040.* met with \([0-9.]*\) ps to spare.*/\1/p; s/.*FLOW-040.* missed by \([0-9.]*\) ps.*/-\1/p' "$log" | head -n 1)

    local macro_area warnings
    macro_area=$(awk '$3 ~ /^(fakeram|fakeregfile)/ { sum += $2 } END { printf "%.3f", sum }' "$out/cells.txt")
    warnings=$(grep -oE '^Warning: \[[A-Z]+-[0-9]+\]' "$log" | tr -d '[]' | awk '{print $2}' | sort -u | xargs)

    local number='^-?[0-9]+(\.[0-9]+)?$'
    [[ $cells =~ $number ]] || { fail "cell count not parsed"; return 1; }
    [[ $area =~ $number ]] || { fail "area not parsed"; return 1; }
    [[ $slack =~ $number ]] || { fail "worst slack not parsed (no timed path?)"; return 1; }
    [[ $estimate =~ $number ]] || { fail "layout-estimate slack (FLOW-040) not parsed"; return 1; }
    if [ "$registers" = 0 ]; then
        register_slack=none
    elif ! [[ $register_slack =~ $number ]]; then
        fail "register-path slack not parsed"; return 1
    fi
    [ -n "$start" ] && [ -n "$end" ] || { fail "worst path not parsed"; return 1; }

    {
        echo "effort $effort"
        echo "cells $cells"
        echo "registers $registers"
        echo "area $area"
        echo "macros ${macro_list# }"
        echo "macro_area $macro_area"
        echo "warnings $warnings"
        echo "slack $slack"
        echo "register_slack $register_slack"
        echo "estimate_slack $estimate"
        echo "violations ${violations:-0}"
        echo "startpoint $start"
        echo "endpoint $end"
        grep -q 'FLOW-042' "$log" && echo "note clock out of reach (FLOW-042)"
    } >> "$summary"

    if awk -v s="$slack" -v e="$estimate" 'BEGIN { exit !(s < 0 || e < 0) }'; then
        echo "result violated" >> "$summary"
        echo "synth $top: setup VIOLATED, slack $slack ps (layout estimate $estimate ps), $start -> $end" >&2
        return 1
    fi
    echo "result met" >> "$summary"
    echo "synth $top: met, slack $slack ps (layout estimate $estimate ps), $cells cells, area $area" >&2
    return 0
}

# -----------------------------------------------------------------------------
# Table of several builds
# -----------------------------------------------------------------------------
table_field() {
    local value
    value=$(summary_field "$1" "$2")
    echo "${value:--}"
}

print_table() {
    local base=$1; shift
    local top s
    local format='%-16s %8s %8s %11s %11s %10s %10s %8s  %s\n'
    printf "$format" unit cells regs "area um2" "macro um2" "slack ps" "reg. ps" "est. ps" result
    for top in "$@"; do
        s=$base/$top/summary.txt
        if [ ! -f "$s" ]; then
            printf "$format" "$top" - - - - - - - failed
            continue
        fi
        printf "$format" "$top" \
            "$(table_field "$s" cells)" "$(table_field "$s" registers)" \
            "$(table_field "$s" area)" "$(table_field "$s" macro_area)" \
            "$(table_field "$s" slack)" "$(table_field "$s" register_slack)" \
            "$(table_field "$s" estimate_slack)" \
            "$(table_field "$s" result)$(sed -n 's/^reason \(.*\)/ (\1)/p' "$s")"
    done
}

mode=${1:-}
case "$mode" in
    unit)
        [ $# -eq 4 ] || { echo "usage: $0 unit FILELIST TOP OUT" >&2; exit 2; }
        run_unit "$2" "$3" "$4"
        ;;
    all)
        [ $# -ge 3 ] || { echo "usage: $0 all OUT TOP.." >&2; exit 2; }
        base=$2; shift 2
        status=0
        for top in "$@"; do
            rm -f "$base/$top/summary.txt"
            run_unit "$root/rtl/$top.f" "$top" "$base/$top" || status=1
        done
        print_table "$base" "$@" | tee "$base/summary.txt"
        exit $status
        ;;
    *)
        echo "usage: $0 unit FILELIST TOP OUT | all OUT TOP.." >&2
        exit 2
        ;;
esac

#!/usr/bin/env bash
# =============================================================================
# elab.sh : structural checks of one shipped build by the synthesis reader
# =============================================================================
set -u
list=$1
top=$2
dir=$(cd "$(dirname "$list")" && pwd)
files=()
while read -r line; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    case "$line" in
        +incdir+*|-I*|-D*|+define+*) continue ;;
    esac
    files+=("$dir/$line")
done < "$list"
gatesyn lint --top "$top" --rules chip --no-latches --check-all -I "$dir/include" "${files[@]}"

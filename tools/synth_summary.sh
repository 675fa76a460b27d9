#!/usr/bin/env bash
# Synthesis result summary
set -euo pipefail

log=${1:?usage: synth_summary.sh SYNTH_LOG}
if [[ ! -s $log ]]; then
    echo "synth_summary: $log is missing or empty" >&2
    exit 1
fi

# Pick the figures out of the results section
read_figure() {
    awk -v key="$1" '
        /^==== / { in_results = ($0 == "==== results") }
        in_results && index($0, key " ") == 1 {
            value = substr($0, length(key) + 2)
            sub(/[[:space:]]+$/, "", value)
            print value
            exit
        }' "$log"
}

missing=0
for section in "results" "cell usage" "worst path" "end"; do
    if ! grep -qx "==== $section" "$log"; then
        echo "synth_summary: section '$section' is missing from $log" >&2
        missing=1
    fi
done

cells=$(read_figure cells)
registers=$(read_figure registers)
area=$(read_figure area)
slack=$(read_figure "worst slack")
tns=$(read_figure "total negative slack")

# Refuse a figure that is absent or not a number
number='^-?[0-9]+(\.[0-9]+)?$'
for name in cells registers area slack tns; do
    if [[ ! ${!name} =~ $number ]]; then
        echo "synth_summary: no $name figure in the results section of $log" >&2
        missing=1
    fi
done
if (( missing )); then
    exit 1
fi

verdict=met
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    verdict=VIOLATED
fi

printf '%-22s %s\n' "cells" "$cells"
printf '%-22s %s\n' "registers" "$registers"
printf '%-22s %s um2\n' "area" "$area"
printf '%-22s %s ns (%s)\n' "worst setup slack" "$slack" "$verdict"
printf '%-22s %s ns\n' "total negative slack" "$tns"
printf '%-22s %s\n' "hold" "not timed by synthesis"

[[ $verdict == met ]]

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
for section in "results" "cell usage" "worst path" "worst endpoints" "end"; do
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

# Read the worst endpoints, one line each, and name the unit of each from its
# instance path (u_sched.u_grant or u_sched/u_grant becomes lsc_sched/u_grant)
endpoints=$(awk '
    /^==== / { in_section = ($0 == "==== worst endpoints"); next }
    !in_section || /^[[:space:]]*$/ { next }
    /^Note: / { next }
    /^Endpoint [^ ]+, slack -?[0-9.]+, from / {
        name = $2; sub(/,$/, "", name)
        slack = $4; sub(/,$/, "", slack)
        unit = "top-level port"
        path = name; sub(/\/[A-Za-z0-9_]+$/, "", path)
        if (path ~ /[.\/]/) {
            count = split(path, part, /[.\/]/)
            unit = part[1]; sub(/^u_/, "lsc_", unit)
            if (count > 2 && part[2] ~ /^u_/) unit = unit "/" part[2]
        }
        printf "%10s ns  %-22s %s\n", slack, unit, name
        next
    }
    { print "unparsed: " $0; bad = 1 }
    END { exit bad }' "$log") || {
    echo "synth_summary: a line of the worst endpoints section of $log did not parse" >&2
    echo "$endpoints" | grep '^unparsed: ' >&2 || true
    missing=1
}
if [[ -z $endpoints ]] && (( ! missing )); then
    echo "synth_summary: the worst endpoints section of $log lists no endpoint" >&2
    missing=1
fi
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
echo "worst endpoints, setup slack at the slow corner:"
echo "$endpoints"

[[ $verdict == met ]]

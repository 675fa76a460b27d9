#!/usr/bin/env bash
# Routed netlist against the RTL, unit by unit
set -euo pipefail

usage="usage: equiv.sh --top T --files F.f --liberty L --synthesized S --unit-netlist U --units 'A B ..' --netlist N --clock C --threads N --memory GB --work DIR"
while (( $# )); do
    case $1 in
        --top) top=$2 ;;
        --files) files=$2 ;;
        --liberty) liberty=$2 ;;
        --synthesized) synthesized=$2 ;;
        --unit-netlist) unit_netlist=$2 ;;
        --units) units=$2 ;;
        --netlist) netlist=$2 ;;
        --clock) clock=$2 ;;
        --threads) threads=$2 ;;
        --memory) memory=$2 ;;
        --work) work=$2 ;;
        *) echo "$usage" >&2; exit 2 ;;
    esac
    shift 2
done
for name in top files liberty synthesized unit_netlist units netlist clock threads memory work; do
    if [[ -z ${!name:-} ]]; then
        echo "$usage" >&2
        exit 2
    fi
done
for file in "$synthesized" "$unit_netlist" "$netlist"; do
    if [[ ! -s $file ]]; then
        echo "equiv: $file is missing, so there is nothing to check" >&2
        exit 1
    fi
done
liberty=$(realpath "$liberty")

# Lay out the work folder, inputs one folder below it
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$synthesized" "$work/in/synth.v"
cp "$unit_netlist" "$work/in/units.v"
cp "$netlist" "$work/in/net.v"
failed=()

# Read the exit status of one proof
verdict() {
    local name=$1 status=$2 seconds=$3 log=$4
    case $status in
        0) echo "equiv: PASS $name ($seconds s)"; return 0 ;;
        1) echo "equiv: FAIL $name, not equivalent ($seconds s), see $log" ;;
        2) echo "equiv: FAIL $name, no answer within the budget ($seconds s), see $log" ;;
        3) echo "equiv: FAIL $name, the netlist was refused, see $log" ;;
        4) echo "equiv: FAIL $name, the job, a library or the reference was refused, see $log" ;;
        *) echo "equiv: FAIL $name, the check could not run (status $status), see $log" ;;
    esac
    failed+=("$name")
    return 0
}

# Prove two netlists equal, register by register
prove_netlists() {
    local name=$1 golden=$2 candidate=$3 status=0 start
    echo "equiv: proving $name, register by register"
    start=$(date +%s)
    (cd "$work" && eqcheck "$golden" "$candidate" --top "$top" --lib "$liberty" \
        --paired --clock "$clock" --threads "$threads" --mem "$memory" --wall 1800 \
        --report "$name.json" --log "$name.log") > "$work/$name.run.log" 2>&1 || status=$?
    tail -n 4 "$work/$name.run.log"
    verdict "$name" "$status" "$(( $(date +%s) - start ))" "$work/$name.run.log"
}

# Prove the top with one unit in place and the others as boxes on both sides
prove_unit() {
    local unit=$1 reference=in/ref_$1.v candidate=in/top_$1.v golden_x=free status=0 start
    if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$work/$reference.findings"; then
        golden_x=dont_care
        echo "equiv: the reference of $unit holds x values, compared as don't care:"
        grep -E '^(x|undriven|full_case|parallel_case) ' "$work/$reference.findings" | sed 's/^/  /'
    fi
    cat > "$work/$unit.yaml" <<JOB
input_paths:
  - ['$reference', '$reference.boxes']
  - ['$candidate', '$reference.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$liberty']
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$clock']
threads: $threads
budget_wall_s: 1800
budget_rss_gb: $memory
report_json: $unit.json
log_file: $unit.log
JOB
    echo "equiv: proving $unit against its RTL"
    start=$(date +%s)
    (cd "$work" && eqcheck --config "$unit.yaml") > "$work/$unit.run.log" 2>&1 || status=$?
    tail -n 1 "$work/$unit.run.log"
    if [[ -s $work/$unit.json ]]; then
        echo "  peak memory $(grep -o '"peak_rss_mb": *[0-9]*' "$work/$unit.json" | grep -o '[0-9]*$') MiB"
    fi
    verdict "$unit" "$status" "$(( $(date +%s) - start ))" "$work/$unit.run.log"
}

# Write the reference of the top from the RTL, with the named units as boxes
write_reference() {
    local output=$1 boxes=() box
    shift
    for box in "$@"; do
        boxes+=(--blackbox "$box")
    done
    gatesyn ref --top "$top" --lib "$liberty" "${boxes[@]}" --findings "$work/$output.findings" \
        -o "$work/$output" -f "$files" > "$work/$output.log" 2>&1 \
        || { tail -n 20 "$work/$output.log"; echo "equiv: the reference for $output could not be written"; return 1; }
}

# Copy the unit netlist without the named units, which become boxes
drop_units() {
    awk -v units=" $* " '
        /^module / { name = $2; sub(/\(.*/, "", name); skip = index(units, " " name " ") > 0 }
        !skip { print }
        /^endmodule/ { skip = 0 }' "$work/in/units.v"
}

# Routed netlist against the flat synthesized one
prove_netlists layout in/synth.v in/net.v

# Flat synthesized netlist against the one that keeps the units
prove_netlists flatten in/units.v in/synth.v

# Each unit against its RTL, inside the top. The units are proved in place
# rather than alone, because an interface port takes its width from the
# parameters of the top (two ports of the outcome table on the feed-forward
# unit, one by default).
for unit in $units; do
    if ! grep -q "^module $unit(" "$work/in/units.v"; then
        echo "equiv: FAIL $unit, the unit netlist holds no module $unit"
        failed+=("$unit")
        continue
    fi
    others=()
    for other in $units; do
        [[ $other == "$unit" ]] || others+=("$other")
    done
    drop_units "${others[@]}" > "$work/in/top_$unit.v"
    if write_reference "in/ref_$unit.v" "${others[@]}"; then
        prove_unit "$unit"
    else
        failed+=("$unit")
    fi
done

if (( ${#failed[@]} )); then
    echo "equiv: FAILED: ${failed[*]}"
    exit 1
fi
echo "equiv: PASS, the routed netlist equal to the RTL by the layout, flatten and unit proofs"

#!/usr/bin/env bash
# Routed netlist against the RTL
set -euo pipefail

usage="usage: equiv.sh --top T --files F.f --liberty L --synthesized S --netlist N --stages DIR --clock C --threads N --work DIR"
while (( $# )); do
    case $1 in
        --top) top=$2 ;;
        --files) files=$2 ;;
        --liberty) liberty=$2 ;;
        --synthesized) synthesized=$2 ;;
        --netlist) netlist=$2 ;;
        --stages) stages=$2 ;;
        --clock) clock=$2 ;;
        --threads) threads=$2 ;;
        --work) work=$2 ;;
        *) echo "$usage" >&2; exit 2 ;;
    esac
    shift 2
done
for name in top files liberty synthesized netlist stages clock threads work; do
    if [[ -z ${!name:-} ]]; then
        echo "$usage" >&2
        exit 2
    fi
done
for file in "$synthesized" "$netlist"; do
    if [[ ! -s $file ]]; then
        echo "equiv: $file is missing, so there is nothing to check" >&2
        exit 1
    fi
done

# Lay out the work folder, inputs one folder below it
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$synthesized" "$work/in/synth.v"
cp "$netlist" "$work/in/net.v"
hints=""
if [[ -d $stages ]]; then
    cp -r "$stages" "$work/in/stages"
    hints="hints: ['in/stages']"
else
    echo "equiv: no synthesis stages in $stages, so the search runs without hints"
fi

# Prove the routed netlist against the synthesized one, register by register
echo "equiv: proving $netlist equal to $synthesized, register by register"
start=$(date +%s)
status=0
(cd "$work" && eqcheck in/synth.v in/net.v --top "$top" --lib "$(realpath "$liberty")" \
    --paired --clock "$clock" --threads "$threads" --wall 1800 \
    --report layout.json --log layout.log) > "$work/layout_run.log" 2>&1 || status=$?
tail -n 6 "$work/layout_run.log"
if (( status != 0 )); then
    echo "equiv: FAIL, the routed netlist was not proved equal to the synthesized one (status $status), see $work/layout_run.log"
    exit 1
fi
echo "equiv: routed netlist equal to the synthesized one ($(( $(date +%s) - start )) s)"

# Write the reference from the RTL
echo "equiv: writing the reference of $top from $files"
gatesyn ref --top "$top" --lib "$liberty" --findings "$work/in/findings.txt" \
    -o "$work/in/ref.v" -f "$files" > "$work/ref.log" 2>&1 \
    || { tail -n 20 "$work/ref.log"; echo "equiv: the reference could not be written"; exit 1; }

# Out-of-range reads in the RTL are x in the reference, and synthesis may give
# them any value. Compare with x as don't care when the findings name x.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
    golden_x=dont_care
    echo "equiv: the reference holds x values (see in/findings.txt), compared as don't care:"
    grep -E '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt" | sed 's/^/  /'
fi

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/synth.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$(realpath "$liberty")']
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$clock']
threads: $threads
budget_wall_s: 3600
report_json: report.json
log_file: eqcheck.log
$hints
JOB

# Prove, and read the exit status
echo "equiv: proving $synthesized equal to the RTL"
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
tail -n 15 "$work/run.log"
case $status in
    0) echo "equiv: PASS, the synthesized and so the routed netlist equal to the RTL ($seconds s)" ;;
    1) echo "equiv: FAIL, not equivalent ($seconds s), see $work/run.log" ;;
    2) echo "equiv: FAIL, no answer within the budget ($seconds s), see $work/run.log" ;;
    3) echo "equiv: FAIL, the netlist was refused, see $work/run.log" ;;
    4) echo "equiv: FAIL, the job, a library or the reference was refused, see $work/run.log" ;;
    *) echo "equiv: FAIL, the check could not run (status $status), see $work/run.log" ;;
esac
exit $(( status != 0 ))

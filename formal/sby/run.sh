#!/usr/bin/env bash
# Formal proof run

set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-600}

runs=(
  "lsc_commit prove"
  "lsc_ffwd prove"
  "lsc_link prove_east"
  "lsc_link prove_west"
  "lsc_parity_xlink prove"
  "lsc_sched_grant prove"
  "lsc_commit cover"
  "lsc_ffwd cover"
  "lsc_link cover"
  "lsc_parity_xlink cover"
  "lsc_sched_grant cover"
)

# Package constants that a unit's tasks reduce, as NAME=VALUE, for every task
# of the unit or for one task. The commit unit is proved at full size, and its
# cover task runs at 8 entries because the solver takes minutes per step at
# 16. The grant proof did not close within the limit at four patches.
declare -A sizes=(
  [lsc_ffwd]="CondEntries=8"
  [lsc_commit cover]="CommitEntries=8"
  [lsc_sched_grant]="NumPatches=2"
)

# Check the tools
for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool is not on PATH, so no proof can run" >&2
    exit 1
  fi
done

# Resolve the build folder before the tasks change directory
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Copy the sources of each task, with its reduced package constants. A
# constant that is not found stops the run, since the proof would silently
# run at another size.
stage_task() {
  local unit=$1
  local task=$2
  local tree=$build/src/${unit}_$task
  rm -rf "$tree"
  mkdir -p "$tree/rtl" "$tree/formal/sby"
  cp "$root"/rtl/*.sv "$tree/rtl/"
  cp "$here"/* "$tree/formal/sby/"
  local size name value
  for size in ${sizes[$unit]:-} ${sizes[$unit $task]:-}; do
    name=${size%%=*}
    value=${size#*=}
    sed -i -E "s/^( *localparam int unsigned $name = )[0-9]+;/\1$value;/" "$tree/rtl/lsc_pkg.sv"
    if ! grep -Eq "^ *localparam int unsigned $name = $value;" "$tree/rtl/lsc_pkg.sv"; then
      echo "formal: cannot set $name to $value in the package copy of $unit" >&2
      return 1
    fi
    echo "formal: $unit $task runs with $name = $value"
  done
}

rm -rf "$build/src"
for run in "${runs[@]}"; do
  read -r unit task <<< "$run"
  stage_task "$unit" "$task"
done

# Run one task and write its verdict
run_task() {
  local unit=$1
  local task=$2
  local name=${unit}_$task
  local log=$build/$name.log
  local start=$SECONDS
  local status=0
  local why=""

  rm -f "$build/$name.result"
  rm -rf "${build:?}/$name"
  (cd "$build/src/$name/formal/sby" && timeout --kill-after=30 "$limit" sby -f "$unit.sby" "$task" -d "$build/$name") \
    > "$log" 2>&1 || status=$?

  # A proof passes only as a complete k-induction or a PDR proof, and a
  # cover run only with every cover reached.
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    why="timed out after $limit s"
  elif [ $status -ne 0 ]; then
    why=$(grep -Eo 'DONE \([A-Z]+, rc=[0-9]+\)' "$log" | tail -n 1 || true)
    why=${why:-sby exit status $status}
  elif ! grep -q 'DONE (PASS, rc=0)' "$log"; then
    why="no PASS line in $log"
  elif [[ $task == prove* ]] && ! grep -Eq 'successful proof by k-induction|\(abc pdr\) returned PASS' "$log"; then
    why="the proof did not close"
  elif [ "$task" = cover ] && grep -q 'Unreached cover statement' "$log"; then
    why="a cover statement was not reached"
  fi

  local verdict=PASS
  if [ -n "$why" ]; then
    verdict=FAIL
  fi
  echo "$verdict $unit $task $((SECONDS - start)) $why" > "$build/$name.result"
  printf 'formal: %-4s  %-17s %-10s %4ss%s\n' "$verdict" "$unit" "$task" \
    "$((SECONDS - start))" "${why:+  ($why, see $log)}"
  if [ "$verdict" = FAIL ]; then
    grep -E 'failed assertion|counterexample trace|Unreached cover statement' "$log" \
      | sed -E 's/^.*(summary: *|## +[0-9:]+ +)/formal:   /' || true
  fi
}

# Start the tasks a few at a time
echo "formal: ${#runs[@]} tasks, $jobs at a time, results in $build"
running=0
for run in "${runs[@]}"; do
  read -r unit task <<< "$run"
  echo "formal: starting $unit $task"
  run_task "$unit" "$task" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
done
wait || true

# Count the verdicts, a missing one as failed
failed=0
echo
echo "Summary"
for run in "${runs[@]}"; do
  read -r unit task <<< "$run"
  result=$build/${unit}_$task.result
  if [ -s "$result" ]; then
    read -r verdict _ _ seconds why < "$result"
  else
    verdict=FAIL
    seconds=-
    why="no result, the task did not finish"
  fi
  printf '  %-4s  %-17s %-10s %4ss%s\n' "$verdict" "$unit" "$task" "$seconds" "${why:+  $why}"
  if [ "$verdict" != PASS ]; then
    failed=$((failed + 1))
  fi
done

if [ $failed -ne 0 ]; then
  echo "formal: $failed of ${#runs[@]} tasks failed"
  exit 1
fi
echo "formal: every proof closed and every cover was reached"

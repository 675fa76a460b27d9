#!/usr/bin/env bash
# Link protocol model runs
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${MODEL_BUILD:-$root/build/model}
limit=${MODEL_LIMIT:-300}

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool is not on PATH (install the rumur package)" >&2
    exit 1
  fi
done
mkdir -p "$out"

failed=0
summary=()

# Check one model. expect is "pass" or the message the run must stop on,
# and the remaining arguments set constants of the model. A counterexample
# run searches with one thread, so that it always stops on the same and
# shortest trace.
check() {
  local name=$1 model=$2 expect=$3
  shift 3
  local source="$out/$name.m" log="$out/$name.log"
  local verdict states seconds start status setting constant value
  local threads=()
  if [ "$expect" != pass ]; then
    threads=(--threads 1)
  fi

  # set the constants of this run
  cp "$here/$model" "$source"
  for setting in "$@"; do
    constant=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $constant : " "$source"; then
      echo "model: $name sets $constant, which $model does not declare" >&2
      exit 1
    fi
    sed -i "s/^  $constant : .*;/  $constant : $value;/" "$source"
  done

  # generate and compile the verifier
  echo "model: $name, building the verifier"
  rumur --deadlock-detection stuck "${threads[@]}" --output "$out/$name.c" "$source" > "$out/$name.gen.log" 2>&1 \
    || { cat "$out/$name.gen.log"; echo "model: $name, rumur failed" >&2; exit 1; }
  cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread \
    || { echo "model: $name, the verifier did not compile" >&2; exit 1; }

  # run it under the time limit
  echo "model: $name, running (limit ${limit} s, expect: $expect)"
  start=$(date +%s)
  status=0
  timeout "$limit" "$out/$name" > "$log" 2>&1 || status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .* rules fired.*/\1/p' "$log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    verdict="FAIL, ran past ${limit} s"
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
      verdict=PASS
    else
      verdict="FAIL, $(grep -m 1 -A 2 'error trace for\|violated' "$log" | tr -s ' \t\n' ' ')"
    fi
  elif [ "$status" -ne 0 ] && grep -qF "$expect" "$log"; then
    verdict="PASS, stopped on the expected counterexample"
  else
    verdict="FAIL, the counterexample \"$expect\" was not found"
  fi

  case $verdict in
    PASS*) ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "model: $name, $verdict, ${states:-no} states in ${seconds} s, log $log"
  summary+=("$(printf '%-34s %10s %5s s  %s' "$name" "${states:-none}" "$seconds" "$verdict")")
}

# Protocol models. --full adds the four-pair program, which takes about
# three minutes on eight threads.
check msg_three_pairs link_msg.m pass
check msg_reset link_msg.m pass PAIRS=2 CONTEXTS=1 RESETS=1
check pipe link_pipe.m pass
if [ "${1:-}" = --full ]; then
  check msg_four_pairs link_msg.m pass PAIRS=4 CONTEXTS=3
fi

# Each rule of the protocol taken out again must give its counterexample
check hazard_erasure_notices link_msg.m \
  "merge commits reliable without a clean report of every round" \
  REPORT_EVERY_ROUND=false
check hazard_no_epoch link_msg.m "READY of another merge paired this one" \
  EPOCH_CHECK=false
check hazard_context_order link_msg.m \
  'liveness property "every pair finishes" violated' CONTEXT_ORDER=false
check hazard_entry_at_start link_msg.m "promised split without a commit entry" \
  ENTRY_AT_GO=false
check hazard_cancel_captured link_msg.m \
  "mask activates a context that no operation holds" \
  PAIRS=2 CONTEXTS=1 RESETS=1 KEEP_CAPTURED=false
check hazard_no_quiet link_msg.m "GO without a held partner" \
  PAIRS=2 CONTEXTS=1 RESETS=1 QUIET_AFTER_RESET=false
check hazard_grant_in_hello_cycle link_pipe.m \
  "owner starts a merge that its partner was not told of" \
  HELLO_BLOCKS_GRANT=false
check hazard_report_timeout_tie link_pipe.m \
  "link timeout erased a report that was on its way" REPORT_WINS_TIE=false
check hazard_timeout_2 link_pipe.m \
  "link timeout erased a report that was on its way" TIMEOUT=2
check hazard_short_quiet_no_flush link_pipe.m \
  "beat sent before the HELLO decoded after the quiet time" \
  QUIET_CYCLES=6 HELLO_FLUSHES_TX=false
check hazard_quiet_2 link_pipe.m \
  "beat sent before the HELLO decoded after the quiet time" QUIET_CYCLES=2

echo
echo "Summary"
printf '%-34s %10s %7s  %s\n' run states time verdict
printf '%s\n' "${summary[@]}"
echo "$(( ${#summary[@]} - failed )) passed, $failed failed"
[ "$failed" -eq 0 ]

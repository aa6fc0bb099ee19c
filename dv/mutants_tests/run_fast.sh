#!/usr/bin/env bash
# ============================================================================
# run_fast.sh : run a testbench, stopping at its first error
# ============================================================================

set -uo pipefail

bin=$1
log=$2
shift 2
name=$(basename "$bin")
report='^(\[[0-9]+\] )?(ERROR|FAIL)'

timeout "${RUN_FAST_SECONDS:-300}" stdbuf -oL "$bin" "$@" > "$log" 2>&1 &
pid=$!

# A report of ERROR or FAIL ends the run, because the testbench itself can
# wait without a cycle bound after a hung case, or run on to its watchdog
# after the first error. A report may start with the cycle in brackets.
while kill -0 "$pid" 2> /dev/null; do
  if grep -qE "$report" "$log"; then
    kill "$pid" 2> /dev/null
    wait "$pid"
    grep -E "$report" "$log" | head -n 5
    echo "FAIL $name"
    exit 1
  fi
  sleep 0.2
done

wait "$pid"
rc=$?
if ((rc == 0)) && grep -q '^PASS' "$log" && ! grep -qE "$report" "$log"; then
  grep '^PASS' "$log"
  exit 0
fi
grep -E "$report" "$log" | head -n 5
echo "FAIL $name: exit code $rc"
exit 1

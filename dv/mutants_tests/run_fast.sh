#!/usr/bin/env bash
# ============================================================================
# run_fast.sh : run a testbench, stopping at its first error
# ============================================================================

set -uo pipefail

bin=$1
log=$2
name=$(basename "$bin")

timeout 300 stdbuf -oL "$bin" > "$log" 2>&1 &
pid=$!

# A report of ERROR or FAIL ends the run, because the testbench itself can
# wait without a cycle bound after a hung case.
while kill -0 "$pid" 2> /dev/null; do
  if grep -qE '^(ERROR|FAIL)' "$log"; then
    kill "$pid" 2> /dev/null
    wait "$pid"
    grep -E '^(ERROR|FAIL)' "$log" | head -n 5
    echo "FAIL $name"
    exit 1
  fi
  sleep 0.2
done

wait "$pid"
rc=$?
if ((rc == 0)) && grep -q '^PASS' "$log" && ! grep -qE '^(ERROR|FAIL)' "$log"; then
  grep '^PASS' "$log"
  exit 0
fi
grep -E '^(ERROR|FAIL)' "$log" | head -n 5
echo "FAIL $name: exit code $rc"
exit 1

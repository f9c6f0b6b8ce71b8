#!/usr/bin/env bash
# Run one testbench simulation and make sure it ends with a verdict
# usage: run_tb.sh NAME COMMAND...

name=$1
shift
log=$(mktemp)
trap 'rm -f "$log"' EXIT

echo "tb: $name: $*"
"$@" 2>&1 | tee "$log"
code=${PIPESTATUS[0]}

if grep -q "^FAIL $name" "$log"; then
  exit 1
fi
if [ "$code" -ne 0 ]; then
  first=$(grep -m 1 -E '^(ERROR|%Error|%Fatal|FATAL)' "$log" | cut -c1-200)
  echo "FAIL $name: simulator exit $code${first:+, first report: $first}"
  exit 1
fi
if ! grep -q "^PASS $name\$" "$log"; then
  echo "FAIL $name: no verdict from the simulation"
  exit 1
fi
exit 0

#!/usr/bin/env bash
# Test verdict
# A run passes when it exits 0, prints a line that starts with PASS and no line that starts
# with FAIL. Both the suite runner and the mutant runner judge runs here.
set -u

if [ $# -ne 2 ]; then
  echo "usage: verdict.sh <exit code> <log>" >&2
  exit 2
fi
code=$1
log=$2

if [ ! -r "$log" ]; then
  echo fail
  exit 1
fi
if [ "$code" = 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
  echo pass
  exit 0
fi
echo fail
exit 1

#!/usr/bin/env bash
# Test suite runner
#
# Reads "name command..." lines from the list file, runs each command with its own log, and
# prints one result line per test and the closing tally. Tests named in the known-issues file are
# run too, but their failure does not fail the suite.
set -u

list=$1
known=${2:-/dev/null}
logdir=${3:-build/logs}
limit=${TEST_TIMEOUT:-900}
mkdir -p "$logdir"

passed=0
failed=0
expected=0
failures=()
while read -r name cmd; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  log="$logdir/$name.log"
  echo "running $name"
  start=$(date +%s)
  timeout "$limit" bash -c "$cmd" >"$log" 2>&1
  rc=$?
  took=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    result=pass
  else
    result=fail
  fi
  if awk '!/^#/ {print $1}' "$known" | grep -qx "$name"; then
    if [ $result = pass ]; then
      echo "  $name: passes but is listed as a known issue (${took}s)"
      passed=$((passed + 1))
    else
      echo "  $name: known issue, failed as listed (${took}s, log $log)"
      expected=$((expected + 1))
    fi
  elif [ $result = pass ]; then
    echo "  $name: pass (${took}s)"
    passed=$((passed + 1))
  else
    [ $rc -eq 124 ] && echo "  $name: timed out after ${limit}s"
    echo "  $name: FAIL (${took}s, log $log)"
    tail -n 20 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
    failures+=("$name")
  fi
done <"$list"

[ $expected -gt 0 ] && echo "$expected known issues failed as listed"
[ $failed -gt 0 ] && echo "failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

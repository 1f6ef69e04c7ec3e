#!/usr/bin/env bash
# Formal proof runner
set -u

list=$1
workdir=$2
limit=${FORMAL_TIMEOUT:-300}
mkdir -p "$workdir"

if [ ! -r "$list" ]; then
  echo "formal: cannot read job list $list"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
failures=()
start_all=$(date +%s)

# Run each job and judge it by its own exit code and result line
# A job passes only with exit code 0 and a PASS line, so a time-out, an undecided proof, a
# missing tool or a crash all count as failures.
while read -r name kind command; do
  case "$name" in
    '' | '#'*) continue ;;
  esac
  log="$workdir/$name.log"
  start=$(date +%s)
  echo "formal: $name started"
  timeout "$limit" bash -c "$command" >"$log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))

  # Read the result line of the job
  if [ "$kind" = sby ]; then
    status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | sed 's/DONE (//')
  else
    status=$(grep -o '^[^ ]*: \(PASS\|FAIL\)' "$log" | tail -n 1 | sed 's/.*: //')
  fi
  if [ "$rc" -eq 124 ]; then
    status="TIMEOUT after ${limit} s"
  elif [ -z "$status" ]; then
    status="no result line, exit code $rc"
  fi

  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "formal: $name PASS (${took} s)"
  else
    failed=$((failed + 1))
    failures+=("$name")
    echo "formal: $name FAIL, $status (${took} s), log $log"
    grep -E 'Assert failed|Assertion failed|%Error|ERROR' "$log" | head -n 5 | sed 's/^/formal:   /'
  fi
done <"$list"

echo "formal: $passed passed, $failed failed in $(($(date +%s) - start_all)) s"
if [ "$failed" -ne 0 ]; then
  echo "formal: failing: ${failures[*]}"
  exit 1
fi
if [ "$passed" -eq 0 ]; then
  echo "formal: no job ran"
  exit 1
fi

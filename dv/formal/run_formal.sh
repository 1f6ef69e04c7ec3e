#!/usr/bin/env bash
# Formal proof runner
set -u

list=$1
workdir=$2
limit=${FORMAL_TIMEOUT:-300}
jobs=${FORMAL_JOBS:-$(nproc 2>/dev/null || echo 1)}
mkdir -p "$workdir"

if [ ! -r "$list" ]; then
  echo "formal: cannot read job list $list"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1

passed=0
failed=0
failures=()
declare -A names=()
declare -A kinds=()
declare -A starts=()
start_all=$(date +%s)

# Run one job and leave its exit code next to the log
run_one() {
  local name=$1 command=$2
  timeout "$limit" bash -c "$command" >"$workdir/$name.log" 2>&1
  echo $? >"$workdir/$name.rc"
}

# Judge a finished job by its own exit code and result line
# A job passes only with exit code 0 and a PASS line, so a time-out, an undecided proof, a
# missing tool or a crash all count as failures.
judge() {
  local name=$1 kind=${kinds[$1]} log="$workdir/$1.log" rc status took
  rc=$(cat "$workdir/$name.rc" 2>/dev/null || echo 127)
  took=$(($(date +%s) - ${starts[$name]}))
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
}

# Wait for any running job and judge it
reap() {
  local pid
  wait -n -p pid
  judge "${names[$pid]}"
  unset "names[$pid]"
}

# Start each listed job once a slot is free
echo "formal: running with $jobs jobs"
while read -r name kind command; do
  case "$name" in
    '' | '#'*) continue ;;
  esac
  while [ ${#names[@]} -ge "$jobs" ]; do reap; done
  echo "formal: $name started"
  rm -f "$workdir/$name.rc"
  kinds[$name]=$kind
  starts[$name]=$(date +%s)
  run_one "$name" "$command" &
  names[$!]=$name
done <"$list"
while [ ${#names[@]} -gt 0 ]; do reap; done

echo "formal: $passed passed, $failed failed in $(($(date +%s) - start_all)) s"
if [ "$failed" -ne 0 ]; then
  echo "formal: failing: ${failures[*]}"
  exit 1
fi
if [ "$passed" -eq 0 ]; then
  echo "formal: no job ran"
  exit 1
fi

#!/usr/bin/env bash
# Test suite runner
set -u

list=$1
known=${2:-/dev/null}
logdir=${3:-build/logs}
durations=${4:-$(dirname "$0")/tests/durations.txt}
limit=${TEST_TIMEOUT:-3600}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 1)}
mkdir -p "$logdir"
verdict=$(dirname "$0")/verdict.sh

if [ ! -x "$verdict" ]; then
  echo "cannot run the verdict script $verdict"
  echo "0 passed, 1 failed"
  exit 1
fi

if [ ! -r "$list" ]; then
  echo "cannot read test list $list"
  echo "0 passed, 1 failed"
  exit 1
fi
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1

passed=0
failed=0
expected=0
failures=()
declare -A names=()
declare -A starts=()

# Run one test and leave its command, the hash of its binary and its exit code next to the log
# The mutant runner reads all three to take a unit test's run as its check without a fault. The
# hash is taken before the run, so a binary rebuilt meanwhile does not match it.
run_one() {
  local name=$1 cmd=$2 log="$logdir/$1.log" binary
  printf '%s\n' "$cmd" >"$logdir/$name.cmd"
  binary=${cmd%% *}
  [ -f "$binary" ] && sha256sum "$binary" | cut -d" " -f1 >"$logdir/$name.bin"
  timeout "$limit" bash -c "$cmd" >"$log" 2>&1
  echo $? >"$logdir/$name.rc"
}

# Judge a finished test and print its result line
report() {
  local name=$1 log="$logdir/$1.log" rc result took
  rc=$(cat "$logdir/$name.rc" 2>/dev/null || echo 127)
  took=$(( $(date +%s) - ${starts[$name]} ))
  echo "$name $took" >>"$logdir/durations.txt"
  result=$("$verdict" "$rc" "$log")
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
    [ "$rc" -eq 124 ] && echo "  $name: timed out after ${limit}s"
    echo "  $name: FAIL (${took}s, log $log)"
    tail -n 20 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
    failures+=("$name")
  fi
}

# Wait for any running test and report it
reap() {
  local pid
  wait -n -p pid
  report "${names[$pid]}"
  unset "names[$pid]"
}

# Order the list by recorded duration, longest first
# A test without a record is placed as if it took a minute, so a new long test still starts early.
order() {
  awk -v known="$durations" '
    BEGIN {
      while ((getline line < known) > 0) {
        split(line, field, " ")
        if (field[1] !~ /^#/ && field[2] != "") took[field[1]] = field[2]
      }
    }
    /^[[:space:]]*$/ || /^#/ { next }
    { printf "%d %d %s\n", ($1 in took) ? took[$1] : 60, NR, $0 }
  ' "$list" | sort -k1,1nr -k2,2n | cut -d" " -f3-
}

# Start each listed test once a job is free
echo "running with $jobs jobs, longest first"
: >"$logdir/durations.txt"
while read -r name cmd; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  while [ ${#names[@]} -ge "$jobs" ]; do reap; done
  echo "running $name"
  rm -f "$logdir/$name.rc" "$logdir/$name.cmd" "$logdir/$name.bin"
  starts[$name]=$(date +%s)
  run_one "$name" "$cmd" &
  names[$!]=$name
done < <(order)
while [ ${#names[@]} -gt 0 ]; do reap; done

[ $expected -gt 0 ] && echo "$expected known issues failed as listed"
[ $failed -gt 0 ] && echo "failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

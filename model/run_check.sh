#!/bin/sh
# Run one Murphi check

set -u

name=$1
source=$2
constants=$3
expect=$4
out=$5
threads=${MODEL_THREADS:-2}
limit=${MODEL_TIMEOUT:-300}
rumur=${RUMUR:-rumur}
cc=${MODEL_CC:-gcc}

model=$out/$name.m
log=$out/$name.log
binary=$out/$name

fail() {
    echo "FAIL $name: $1, see $log"
    exit 1
}

# Copy the source and set the instance constants
cp "$source" "$model" || fail "cannot copy $source"
for pair in $(echo "$constants" | tr ',' ' '); do
    key=${pair%%=*}
    value=${pair#*=}
    sed -i "s/^  $key : [0-9]*;/  $key : $value;/" "$model"
    grep -q "^  $key : $value;" "$model" || fail "constant $key not found"
done

# Generate and compile the verifier
echo "model: $name: generating and compiling"
"$rumur" --quiet --threads "$threads" --pack-state off --deadlock-detection stuck \
    --colour off --output "$binary.c" "$model" > "$log" 2>&1 || fail "rumur failed"
"$cc" -O2 -mcx16 -o "$binary" "$binary.c" -lpthread >> "$log" 2>&1 || fail "compile failed"

# Run under the time limit
echo "model: $name: running, expecting $expect"
start=$(date +%s)
timeout "$limit" "$binary" > "$log" 2>&1
code=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$log" | tail -1)
if [ $code -eq 124 ]; then
    fail "time-out after $seconds s"
elif [ $code -eq 0 ] && grep -q 'No error found' "$log"; then
    outcome=pass
elif [ $code -eq 1 ] && grep -q 'error trace for the error' "$log"; then
    outcome=fail
elif [ $code -eq 1 ]; then
    fail "$(grep -m1 'not hit' "$log" | sed 's/^[[:space:]]*//')"
else
    fail "verifier exit code $code"
fi

# Report the first error of a failing run
if [ $outcome = fail ]; then
    reason=$(grep -m1 -A2 'error trace for the error' "$log" | tail -1 | sed 's/^[[:space:]]*//')
    echo "model: $name: $reason"
fi

# Compare with the expected outcome
[ $outcome = "$expect" ] || fail "$outcome, expected $expect"
echo "PASS $name: $outcome as expected, $states, $seconds s"

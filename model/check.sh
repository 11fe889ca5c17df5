#!/bin/sh
# Run one model verifier and judge its result
#
# usage: check.sh VERIFIER LOG [EXPECTED_ERROR]
# With EXPECTED_ERROR the run passes only if the checker reports that error.

set -u
verifier=$1
log=$2
expected=${3:-}
name=$(basename "$verifier")

# Run the verifier
echo "model: $name running"
start=$(date +%s)
"$verifier" > "$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

# Pick the summary out of the log
states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .* fired in .*/\1/p' "$log" | tail -n 1)
message=$(sed -n '/error trace for the error:/,$p' "$log" | sed -n '2,6p' | sed '/^[[:space:]]*$/d' | head -n 1 | sed 's/^[[:space:]]*//')
if [ -z "$message" ]; then
  message=$(grep -m 1 -E 'cover ".*" not hit' "$log" | sed 's/^[[:space:]]*//')
fi
if [ -z "$message" ]; then
  message=$(grep -m 1 -iE 'deadlock|failed|error:' "$log" | sed 's/^[[:space:]]*//')
fi

# Print the rules of a counterexample trace
print_trace() {
  echo "model: $name counterexample, full trace in $log"
  grep -E '^(Startstate|Rule) ' "$log" | sed 's/^/  /'
}

if [ -z "$expected" ]; then
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$log" && [ -n "$states" ]; then
    echo "model: $name passed, $states states in $seconds s"
    exit 0
  fi
  echo "model: $name FAILED (exit $status): ${message:-no result in the log}"
  print_trace
  exit 1
fi

if [ "$status" -ne 0 ] && [ -n "$message" ] && echo "$message" | grep -qF "$expected"; then
  echo "model: $name fails as expected: $message ($seconds s)"
  exit 0
fi
echo "model: $name did not report \"$expected\" (exit $status): ${message:-no error}"
exit 1

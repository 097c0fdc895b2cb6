#!/usr/bin/env bash
# Runs each test:seed pair of the input unit testbench and prints the pass count.
set -u
bin=$1
dir=$2
runs=$3
passed=0
failed=0
for run in $runs; do
  test=${run%%:*}
  seed=${run##*:}
  log="$dir/${test}_$seed.log"
  timeout "${TEST_TIMEOUT:-600}" "$bin" +TEST="$test" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -qE "%Error|Assertion failed" "$log"; then
    passed=$((passed + 1))
    echo "PASS ltm_in $test $seed"
  else
    failed=$((failed + 1))
    echo "FAIL ltm_in $test $seed: $(grep -m1 -E 'TEST FAILED|%Error|Assertion failed|ERROR' "$log" | cut -c1-160)"
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

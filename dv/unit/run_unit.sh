#!/usr/bin/env bash
set -u
name=$1
bin=$2
dir=$3
seeds=$4
passed=0
failed=0
for seed in $seeds; do
  log="$dir/run_$seed.log"
  timeout "${TEST_TIMEOUT:-900}" "$bin" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -qE "%Error|Assertion failed" "$log"; then
    passed=$((passed + 1))
    echo "PASS unit_$name $seed"
  else
    failed=$((failed + 1))
    echo "FAIL unit_$name $seed: $(grep -m1 -E 'TEST FAILED|%Error|Assertion failed|ERROR' "$log" | cut -c1-160)"
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

#!/usr/bin/env bash
set -u
sim=$1
logs=$2
list=$3
known=$4
jobs=${5:-2}
data=${6:-}
limit=${TEST_TIMEOUT:-600}

mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.result "$logs"/*.status
if [ -n "$data" ]; then
  mkdir -p "$data"
  rm -f "$data"/*.dat
fi

run_one() {
  local name=$1 seed=$2
  local log="$logs/${name}_${seed}.log"
  local start end status line coverage=()
  [ -n "$data" ] && coverage=(+verilator+coverage+file+"$data/${name}_${seed}.dat")
  start=$(date +%s)
  timeout "$limit" "$sim" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "${coverage[@]}" > "$log" 2>&1
  status=$?
  echo "$status" > "$logs/${name}_${seed}.status"
  end=$(date +%s)
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "%Error" "$log"; then
    echo "PASS $name $seed $((end - start))s" > "$logs/${name}_${seed}.result"
  else
    line=$(grep -m1 -E "^TEST FAILED|%Error|Assertion failed" "$log" | cut -c1-160)
    [ $status -eq 124 ] && line="timed out after ${limit}s"
    [ -z "$line" ] && line="exit status $status, no verdict"
    echo "FAIL $name $seed $((end - start))s: $line" > "$logs/${name}_${seed}.result"
  fi
}
export -f run_one
export sim logs limit data

# The runs of the tests named in TEST_FIRST start first, the others keep the order of the list.
runs=$(grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name seeds; do
  for seed in $seeds; do echo "$name $seed"; done
done)
first=" ${TEST_FIRST:-} "
{
  while read -r name seed; do
    [[ $first == *" $name "* ]] && echo "$name $seed"
  done <<< "$runs"
  while read -r name seed; do
    [[ $first == *" $name "* ]] || echo "$name $seed"
  done <<< "$runs"
} | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"'

passed=0
failed=0
unexpected=0
while read -r name seeds; do
  for seed in $seeds; do
    result=$(cat "$logs/${name}_${seed}.result" 2>/dev/null || echo "FAIL $name $seed: no result")
    if [[ $result == PASS* ]]; then
      passed=$((passed + 1))
      echo "$result"
    else
      failed=$((failed + 1))
      reason=$(grep -E "^$name\s" "$known" 2>/dev/null | head -1 | cut -d' ' -f2-)
      if [ -n "$reason" ]; then
        echo "$result (known failing: $reason)"
      else
        unexpected=$((unexpected + 1))
        echo "$result"
      fi
    fi
  done
done < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')

echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]

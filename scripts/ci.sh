#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

# CORE BUDGET
# The cores a step asks for below are for 8 cores and are scaled to the budget. A step gets
# them in $n, or fewer when fewer are free, so a smaller machine runs the same steps in more
# time.
budget=${CI_CORES:-$(nproc)}
[ "$budget" -ge 1 ] 2> /dev/null || budget=1

# STEPS
# A step is a name, its cores, the steps it waits for and its command. A step waiting for a
# build runs only if the build passed, and one waiting for "~name" runs once that step has
# finished, whatever its result. Free cores go to the first waiting step in this list, so the
# longest chains come first. A build is not counted as a check, but a failed build is counted
# as a failure, and so is every step that needed it.
names=()
declare -A cores after command state started pids
step() {
  names+=("$1")
  cores[$1]=$((($2 * budget + 4) / 8))
  [ "${cores[$1]}" -ge 1 ] || cores[$1]=1
  after[$1]=$3
  command[$1]=$4
  state[$1]=waiting
}

step formal 2 "" 'make formal FORMAL_JOBS=$n'
step build-cov 6 "" 'make sim-cov SIM_JOBS=$n'
step test 6 "build-cov" 'make test TEST_JOBS=$n'
step coverage 1 "~test" 'make coverage'
step build-sim 4 "" 'make sim SIM_JOBS=$n'
step mutants 6 "build-sim" 'make mutants MUTANT_JOBS=$n'
step build-macros 2 "" 'make sim-macros SIM_JOBS=$n'
step build-reduced 2 "" 'make sim-reduced SIM_JOBS=$n'
step psnr 2 "build-sim" 'make psnr PSNR_JOBS=$n'
step test-reduced 2 "build-reduced" 'make test-reduced TEST_JOBS=$n JOBS=$n'
step test-macros 2 "build-macros" 'make test-macros TEST_JOBS=$n'
step unit 2 "" 'make unit JOBS=$n'
step accuracy 1 "" 'make accuracy'
step elab 1 "" 'make elab'
step lint 1 "" 'make lint'
step regs 1 "" 'make regs'

# TONE MAPPER
# Its test list runs once, in the instrumented build, which fails on a failing run as well as on
# coverage. The mutants look their tests up in the plain build, which the scene runs use too.
step ltm-coverage 2 "" 'make ltm-coverage LTM_SIM_JOBS=$n LTM_COV_JOBS=$n'
step build-ltm 2 "" 'make ltm-sim LTM_SIM_JOBS=$n'
step ltm-mutants 3 "build-ltm" 'make ltm-mutants LTM_MUTANT_JOBS=$n'
step ltm-accuracy 1 "build-ltm" 'make ltm-accuracy'
step ltm-unit 2 "" 'make ltm-unit SIM_JOBS=$n'
step ltm-formal 2 "" 'make ltm-formal LTM_FORMAL_JOBS=$n'
step ltm-lint 1 "" 'make ltm-lint'
step ltm-elab 1 "" 'make ltm-elab'
step ltm-regs 1 "" 'make ltm-regs'

passed=0
failed=0
used=0
begin=$(date +%s)
mkdir -p build/ci

# REPORT
finish() {
  local name=$1 status=$2 took from cpu summary p f
  local log="build/ci/$name.log"
  took=$(($(date +%s) - ${started[$name]}))
  from=$((${started[$name]} - begin))
  cpu=$(tail -1 "build/ci/$name.cpu" 2> /dev/null | tr 'ms' '  ' \
    | awk 'NF == 4 {printf "%d", $1 * 60 + $2 + $3 * 60 + $4}')
  took="${took}s, start +${from}s, n=${cores[$name]}, cpu ${cpu:-?}"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" \
    | awk '{p += $1; f += $3} END {if (NR) printf "%d passed, %d failed", p, f}')
  if [ "$status" -eq 0 ]; then state[$name]=passed; else state[$name]=failed; fi
  if [ -n "$summary" ]; then
    read -r p _ f _ <<< "$summary"
    passed=$((passed + p))
    failed=$((failed + f))
    [ "$status" -ne 0 ] && [ "$f" -eq 0 ] && failed=$((failed + 1))
    echo "$name: $summary, exit $status, ${took}s"
  elif [ "$status" -eq 0 ]; then
    case $name in
      build-*) echo "$name: built, ${took}s" ;;
      *) passed=$((passed + 1)); echo "$name: passed, ${took}s" ;;
    esac
  else
    failed=$((failed + 1))
    echo "$name: FAILED (exit $status), ${took}s"
  fi
  if [ "$status" -ne 0 ]; then
    tail -25 "$log" | sed "s/^/  $name| /"
  fi
}

# Prints whether a step can start: "go", "wait" or the failed build it needed.
ready() {
  local need
  for need in ${after[$1]}; do
    case ${state[${need#\~}]} in
      waiting | running) echo wait; return ;;
      failed) [ "${need:0:1}" != "~" ] && { echo "$need"; return; } ;;
    esac
  done
  echo go
}

# SCHEDULER
running=0
while :; do
  for name in "${names[@]}"; do
    [ "${state[$name]}" = waiting ] || continue
    verdict=$(ready "$name")
    [ "$verdict" = wait ] && continue
    if [ "$verdict" != go ]; then
      state[$name]=failed
      failed=$((failed + 1))
      echo "$name: FAILED (not run, $verdict failed), 0s"
      continue
    fi
    want=${cores[$name]}
    [ "$want" -gt $((budget - used)) ] && want=$((budget - used))
    [ "$want" -lt 1 ] && continue
    started[$name]=$(date +%s)
    n=$want bash -c "${command[$name]}"'
      status=$?; times > "build/ci/$0.cpu"; exit $status' "$name" > "build/ci/$name.log" 2>&1 < /dev/null &
    pids[$!]=$name
    cores[$name]=$want
    state[$name]=running
    used=$((used + want))
    running=$((running + 1))
  done
  [ $running -eq 0 ] && break
  wait -n -p done_pid
  status=$?
  name=${pids[$done_pid]}
  unset "pids[$done_pid]"
  used=$((used - cores[$name]))
  running=$((running - 1))
  finish "$name" "$status"
done

# A step still waiting here had a prerequisite that never finished.
for name in "${names[@]}"; do
  if [ "${state[$name]}" = waiting ]; then
    failed=$((failed + 1))
    echo "$name: FAILED (never started)"
  fi
done

echo "ci: $(($(date +%s) - begin))s on $budget cores"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

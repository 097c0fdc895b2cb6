#!/usr/bin/env bash
# Runs one proof task and prints its result line; the exit status is 0 only for a pass.
set -u

task=$1
sby_file=$2
sby_task=$3
limit=$4
work=build/formal/$task

mkdir -p build/formal
start=$(date +%s)
timeout --kill-after=10 "$limit" sby -f -d "$work" "$sby_file" "$sby_task" >"$work.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

# A pass needs the engine's own verdict as well as a zero exit status.
status=ERROR
if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
  status=TIMEOUT
elif [ -f "$work/status" ]; then
  status=$(awk '{print $1; exit}' "$work/status")
fi
if [ "$rc" -ne 0 ] && [ "$status" = PASS ]; then
  status=ERROR
fi

# The rendered config keeps the task's own lines after the common ones, so the last one counts.
mode=$(awk '$1 == "mode" {m = $2} END {print m}' "$work/config.sby" 2>/dev/null)
depth=$(awk '$1 == "depth" {d = $2} END {print d}' "$work/config.sby" 2>/dev/null)
engine=$(awk '/^\[engines\]/ {getline; print $1; exit}' "$work/config.sby" 2>/dev/null)
case "$mode" in
  bmc) scope="bounded, depth ${depth:-20}" ;;
  cover) scope="cover, depth ${depth:-20}" ;;
  prove)
    if [ "$engine" = smtbmc ]; then
      scope="proof, ${depth:-20}-induction"
    else
      scope="proof, $engine"
    fi
    ;;
  *) scope="mode unknown" ;;
esac

printf 'formal %-14s %-8s %-24s %4d s\n' "$task" "$status" "$scope" "$seconds" | tee "$work.result"
if [ "$status" != PASS ]; then
  grep -h 'failed assertion\|counterexample trace\|ERROR' "$work.log" | sed 's/^/    /' | head -n 8
  exit 1
fi

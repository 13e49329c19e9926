#!/usr/bin/env bash
# Run one self-checking test in the simulator: sim.sh NAME FILELIST TOP SEED [EXTRA...]
# GX_SIM_FOUR_STATE=1 runs it in four states with X at every register start
set -u

name=$1
filelist=$2
top=$3
seed=$4
shift 4

log=build/tests/$name.log
status=build/tests/$name.status
limit=${GX_SIM_TIMEOUT:-900}
mkdir -p build/tests
rm -f "$status"

# The whole hierarchy runs two-state so that every register, memory and
# testbench variable starts from a value drawn from the seed. Plain -initreg
# only reaches UDP tables and leaves registers at X. Poppy's own default is
# four states, which the four-state mode keeps.
options=(-f "$filelist" --top "$top" --seed "$seed" --timescale 1ns/1ps)
if [ -z "${GX_SIM_FOUR_STATE:-}" ]; then
  options+=(--two-state="random:$seed" --two-state-module "$top")
fi
options+=("$@")

# Compile alone first where a build error must be told from a failing test
if [ -n "${GX_SIM_CHECK_BUILD:-}" ]; then
  if ! "${GX_POPPY:-poppy}" sim "${options[@]}" --lint-only >"$log" 2>&1; then
    echo build >"$status"
    echo "sim: $name does not build ($log)" >&2
    exit 1
  fi
fi

timeout --kill-after=10 "$limit" "${GX_POPPY:-poppy}" sim "${options[@]}" >"$log" 2>&1
result=$?

last=$(awk 'NF { line = $0 } END { sub(/[ \t\r]+$/, "", line); print line }' "$log")
if [ "$result" -eq 124 ] || [ "$result" -eq 137 ]; then
  echo timeout >"$status"
  echo "sim: $name timed out after $limit s ($log)" >&2
  exit 1
fi
if [ "$result" -ne 0 ] || [ "$last" != "TEST PASSED" ]; then
  echo fail >"$status"
  echo "sim: $name exit $result, last line '$last' ($log)" >&2
  exit 1
fi
echo pass >"$status"

#!/usr/bin/env bash
# Run a testbench on a synthesized or routed netlist from unknown values: gate_sim.sh NAME FILELIST TOP SEED [EXTRA...]
set -u

name=$1
filelist=$2
top=$3
seed=$4
shift 4

log=build/gate/$name.log
mkdir -p build/gate
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=()
for file in "$cells"/*RVT*.v "$cells/empty.v"; do
  models+=(-v "$file")
done

# Four states throughout, so every register and net starts at X. The cell
# models' timing checks are off, as the netlist runs without delays.
timeout --kill-after=10 "${GX_SIM_TIMEOUT:-3600}" "${GX_POPPY:-poppy}" sim -f "$filelist" \
  "${models[@]}" --top "$top" --seed "$seed" --timescale 1ns/1ps -nospecify "$@" >"$log" 2>&1
result=$?

last=$(awk 'NF { line = $0 } END { sub(/[ \t\r]+$/, "", line); print line }' "$log")
if [ "$result" -ne 0 ] || [ "$last" != "TEST PASSED" ]; then
  echo "gate: $name exit $result, last line '$last' ($log)" >&2
  exit 1
fi
echo "gate: $name passed"

#!/usr/bin/env bash
# Synthesis and layout of one unit of the large build: tools/pnr.sh UNIT
set -u -o pipefail

unit=$1
root=$PWD
dir=$root/build/pnr/$unit
threads=${GX_PNR_THREADS:-4}
rm -rf "$dir"
mkdir -p "$dir"
start=$(date +%s)

if ! gatesyn tools/unit_synth.tcl "$unit" "$dir/synth" "$threads" >"$dir/synth.log" 2>&1; then
  tail -n 20 "$dir/synth.log"
  echo "pnr: synthesis of $unit failed"
  exit 1
fi

# The flow takes our netlist and constraints as its synthesis results. Naming
# both with -o keeps make from running its own synthesis over them.
results=$dir/flow/results/asap7/$unit/base
mkdir -p "$results"
cp "$dir/synth/gx_unit_$unit.v" "$results/1_2_yosys.v"
cp syn/gx_units.sdc "$results/1_2_yosys.sdc"
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit" \
  GX_NETLIST="$dir/synth/gx_unit_$unit.v" WORK_HOME="$dir/flow" NUM_CORES="$threads" \
  OPENROAD_EXE="$(command -v laypnr)" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish >"$dir/flow.log" 2>&1; then
  tail -n 30 "$dir/flow.log"
  echo "pnr: layout of $unit failed"
  exit 1
fi

echo "run_time_s $(($(date +%s) - start))" >>"$dir/flow/reports/asap7/$unit/base/gx_summary.txt"
syn/layout_summary.sh "$dir/flow/reports/asap7/$unit/base" "$unit" | tee "$dir/summary.txt"

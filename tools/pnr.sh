#!/usr/bin/env bash
# Synthesis and layout of one unit of the large build: tools/pnr.sh [--check] UNIT
set -u -o pipefail

check_only=0
if [[ ${1:-} == --check ]]; then
  check_only=1
  shift
fi
unit=$1
top=gx_unit_$unit
root=$PWD
dir=$root/build/pnr/$unit
threads=${GX_PNR_THREADS:-4}
macros=(fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46)

# Unit top against the RTL, in seconds. gatesyn lint refuses an input of the
# unit that the top leaves open, but it passes an open output and a port of
# another width, which synthesis then drops or pads without a word, so slang
# refuses those.
check_log=$root/build/pnr/check_$unit.log
mkdir -p "$root/build/pnr"
boxes=()
for macro in "${macros[@]}"; do
  boxes+=(--blackbox "$macro")
done
models=()
while read -r model; do
  [[ -n $model ]] && models+=(--ours "$model")
done <dv/models/models.f
if ! { gatesyn lint --top "$top" --rules chip --no-latches "${boxes[@]}" \
  "${models[@]}" -f rtl/gx_noc.f "syn/units/$top.sv" &&
  slang -q -Werror=unknown-warning-option -Werror=unconnected-port \
    -Werror=unconnected-output-port -Werror=port-width-trunc -Werror=port-width-expand \
    -f rtl/gx_noc.f -f dv/models/models.f "syn/units/$top.sv" --top "$top"; } >"$check_log" 2>&1; then
  grep -E 'error|ERROR|LINT-' "$check_log" | head -n 20
  echo "pnr: the layout top of $unit does not match the RTL ($check_log)"
  exit 1
fi
if [[ $check_only -eq 1 ]]; then
  echo "pnr: the layout top of $unit matches the RTL"
  exit 0
fi

rm -rf "$dir"
mkdir -p "$dir"
start=$(date +%s)

# Peak memory of synthesis, where GNU time is at hand
measure=()
if [[ -x /usr/bin/time ]]; then
  measure=(/usr/bin/time -f %M -o "$dir/synth_peak_kb")
fi
if ! "${measure[@]}" gatesyn tools/unit_synth.tcl "$unit" "$dir/synth" "$threads" >"$dir/synth.log" 2>&1; then
  tail -n 20 "$dir/synth.log"
  echo "pnr: synthesis of $unit failed"
  exit 1
fi

# The flow takes our netlist and constraints as its synthesis results. Naming
# both with -o keeps make from running its own synthesis over them.
results=$dir/flow/results/asap7/$unit/base
mkdir -p "$results"
cp "$dir/synth/$top.v" "$results/1_2_yosys.v"
cp syn/gx_units.sdc "$results/1_2_yosys.sdc"
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit" \
  GX_NETLIST="$dir/synth/$top.v" WORK_HOME="$dir/flow" NUM_CORES="$threads" \
  OPENROAD_EXE="$(command -v laypnr)" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish >"$dir/flow.log" 2>&1; then
  tail -n 30 "$dir/flow.log"
  echo "pnr: layout of $unit failed"
  exit 1
fi

# Run time, and the peak memory of synthesis and of the worst flow stage
reports=$dir/flow/reports/asap7/$unit/base
{
  echo "run_time_s $(($(date +%s) - start))"
  if [[ -s $dir/synth_peak_kb ]]; then
    echo "synth_peak_mb $(($(tail -n 1 "$dir/synth_peak_kb") / 1024))"
  fi
  cat "$dir/flow/logs/asap7/$unit/base/"*.log |
    awk 'match($0, /Peak memory: [0-9]+KB/) { kb = substr($0, RSTART + 13, RLENGTH - 15) + 0
      if (kb > peak) peak = kb } END { if (peak > 0) printf "flow_peak_mb %d\n", peak / 1024 }'
} >>"$reports/gx_summary.txt"
syn/layout_summary.sh "$reports" "$unit" | tee "$dir/summary.txt"

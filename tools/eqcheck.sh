#!/usr/bin/env bash
# Equivalence of a unit's netlist with its RTL: tools/eqcheck.sh UNIT synth|routed
#
# Takes the reference, the stages and the netlists that tools/pnr.sh left in
# build/pnr/UNIT. Only a proof passes.
set -u -o pipefail

unit=$1
which=$2
top=gx_unit_$unit
root=$PWD
pnr=$root/build/pnr/$unit
case $which in
  synth) netlist=$pnr/synth/$top.v ;;
  routed) netlist=$pnr/flow/results/asap7/$unit/base/6_final.v ;;
  *) echo "eqcheck: no netlist '$which'"; exit 1 ;;
esac
for file in "$netlist" "$pnr/synth/reference.v" "$pnr/synth/reference.v.boxes"; do
  if [[ ! -s $file ]]; then
    echo "eqcheck: $file is missing, run the layout first"
    exit 1
  fi
done

# The checker refuses inputs in its own folder, so they go one folder below
dir=$root/build/eqcheck/$unit/$which
rm -rf "$dir"
mkdir -p "$dir/in"
cp "$pnr/synth/reference.v" "$pnr/synth/reference.v.boxes" "$dir/in/"
cp "$netlist" "$dir/in/netlist.v"
cp -r "$pnr/synth/stages" "$dir/in/stages"

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO INVBUF OA SIMPLE; do
  libs+=("$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz)
done
libs+=("$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
for macro in fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
  libs+=("$lib_dir/$macro.lib")
done
lib_list=$(printf "'%s', " "${libs[@]}")

# Both designs are compared from the end of a reset. Without it the target
# gave no answer, because synthesis had encoded some state afresh and the
# netlist may then power up in a state that the RTL lacks. Nothing in the RTL
# relies on a power-up value.

# Units with a port clock: the checker cannot judge pulses and crossings
# between two clocks, so that rule is off for them
clocks="'clk'"
resets="rst_n: 0"
extra=""
if [[ $unit == conv_* ]]; then
  clocks="'clk', 'ep_clk'"
  resets="rst_n: 0, ep_rst_n: 0"
  extra="control_rule: off"
fi

cat >"$dir/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: [$clocks]
reset: {$resets}
reset_cycles: ${GX_EQCHECK_RESET_CYCLES:-4}
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: ${GX_EQCHECK_WALL:-3600}
threads: ${GX_EQCHECK_THREADS:-4}
$extra
JOB

cd "$dir" || exit 1
eqcheck --config job.yaml >run.log 2>&1
result=$?
tail -n 5 run.log
case $result in
  0) echo "PROVED $unit $which" ;;
  1) echo "NOT EQUIVALENT $unit $which" ;;
  2) echo "NO ANSWER $unit $which" ;;
  *) echo "FAILED $unit $which (exit $result)" ;;
esac
exit $((result != 0))

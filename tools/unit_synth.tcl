# Synthesis of one layout unit: gatesyn tools/unit_synth.tcl UNIT OUT_DIR THREADS
#
# Writes the flat netlist for layout, the stages that guide the equivalence
# check, and the flat reference of the RTL that the check compares against.

lassign $argv unit out_dir threads
set top gx_unit_$unit
file mkdir $out_dir
set_thread_count $threads

# Slow-corner RVT cells first, because the first library sets the time unit
# and the macros' files are in ns
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
read_liberty $cell_libs
foreach macro {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46} {
  read_liberty $lib_dir/$macro.lib
}

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# A register that holds its complement cannot be paired in the equivalence check
set_design_rules -same_polarity

set list_file [open rtl/gx_noc.f]
set sources [split [string trim [read $list_file]] "\n"]
close $list_file
lappend sources syn/units/$top.sv
read_rtl -top $top -ignore_assertions {*}$sources

read_sdc syn/gx_units.sdc

synthesize -effort medium -stages $out_dir/stages
write_netlist -flat $out_dir/$top.v
write_reference -findings $out_dir/reference.found $out_dir/reference.v

report_results > $out_dir/results.rpt
report_checks -path_count 10 -format end > $out_dir/ends.rpt

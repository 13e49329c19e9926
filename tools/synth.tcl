# Synthesis and timing of one build: gatesyn tools/synth.tcl large|small OUT_DIR THREADS

lassign $argv build out_dir threads
if {$build ni {large small}} {
  error "unknown build '$build'"
}
file mkdir $out_dir
set_thread_count $threads

# Slow-corner RVT cells, then the register file macros. The first library
# sets the time unit, and the macros' files are in ns.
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

# The platform's cells that layout must not see
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Tiles and routers keep their ports and are built one at a time, because the
# large build built whole was killed for memory at 12 GB
set_keep_hierarchy -ports gx_tile gx_router

# Sources: the shipped file list under the lint top, which sets the build
set list_file [open rtl/gx_noc.f]
set sources [split [string trim [read $list_file]] "\n"]
close $list_file
lappend sources dv/lint/gx_lint_noc.sv
if {$build eq "small"} {
  read_rtl -top gx_lint_noc -define GX_SMALL -ignore_assertions {*}$sources
} else {
  read_rtl -top gx_lint_noc -ignore_assertions {*}$sources
}

read_sdc syn/gx_noc.sdc

synthesize -effort medium
write_netlist $out_dir/gx_noc_$build.v

# Reports
report_results > $out_dir/results.rpt
report_memories > $out_dir/memories.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_checks -path_count 10 > $out_dir/paths.rpt
report_checks -path_count 10 -format end > $out_dir/ends.rpt
report_checks -path_count 50000 -slack_max 0 -format end > $out_dir/violators.rpt
report_estimate > $out_dir/estimate.rpt

# Bounded clock crossings: gray pointers both ways, then FIFO entries
set crossings {
  {*_fifo.wr_gray_q[*]*} {*_fifo.u_wr_ptr_sync.stage_q[0]*}
  {*_fifo.g_drop_cut.wr_shown_q[*]*} {*_fifo.u_wr_ptr_sync.stage_q[0]*}
  {*_fifo.rd_gray_q[*]*} {*_fifo.u_rd_ptr_sync.stage_q[0]*}
  {*_fifo.mem_q[*]*} {*_fifo.out_data_q[*]*}
}
close [open $out_dir/crossings.rpt w]
foreach {from to} $crossings {
  report_checks -from [get_cells -hierarchical $from] -to [get_cells -hierarchical $to] -format end \
    >> $out_dir/crossings.rpt
}

# Half-cycle paths from the falling-edge samples of the port resets
report_checks -from [get_cells -hierarchical {*.live_q*}] -path_count 10 -format end > $out_dir/live.rpt

# Worst path into each clock, a file each
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  report_checks -to [get_clocks $name] -format end > $out_dir/clock_$name.rpt
}

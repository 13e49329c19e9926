# Figures of a finished unit, one "name value" line each, for the summary
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set cells 0
set macros 0
set unplaced 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$inst isPlaced]} {
    incr unplaced
  }
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# A signal or clock net with two pins or more and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Every port other than a clock needs a minimum and a maximum delay
check_setup -verbose -no_input_delay -no_output_delay > $::env(REPORTS_DIR)/gx_port_delays.rpt
set port_delays_set [check_setup -no_input_delay -no_output_delay]

# Worst path from the mesh reset through a register's clear or preset arc. A
# unit without one would leave the reset's assertion untimed.
set clear_through [all_registers -output_pins]
set clear_paths [find_timing_paths -from [get_ports rst_n] -through $clear_through \
  -path_delay max -corner WC]
set clear_arc_wns none
if {[llength $clear_paths] > 0} {
  set clear_arc_wns [get_property [lindex $clear_paths 0] slack]
}
report_checks -from [get_ports rst_n] -through $clear_through -path_delay max -corner WC \
  -fields {input_pins fanout} -digits 1 > $::env(REPORTS_DIR)/gx_clear_arcs.rpt
report_checks -from [get_ports rst_n] -through $clear_through -path_delay min -corner BC \
  -fields {input_pins fanout} -digits 1 >> $::env(REPORTS_DIR)/gx_clear_arcs.rpt

set registers [expr {[llength [all_registers -edge_triggered]] - $macros}]
set antennas [check_antennas]
report_power -corner WC > $::env(REPORTS_DIR)/gx_power.rpt

set summary [open $::env(REPORTS_DIR)/gx_summary.txt w]
foreach {name value} [list \
  setup_wns_wc [worst_slack -max -corner WC] \
  setup_tns_wc [total_negative_slack -max -corner WC] \
  setup_wns_bc [worst_slack -max -corner BC] \
  hold_wns_bc [worst_slack -min -corner BC] \
  hold_wns_wc [worst_slack -min -corner WC] \
  clear_arc_wns_wc $clear_arc_wns \
  cells $cells \
  registers $registers \
  macros $macros \
  area_um2 [format %.1f $cell_area] \
  utilisation [format %.3f [expr {$cell_area / $core_area}]] \
  unplaced $unplaced \
  unrouted $unrouted \
  antenna_violations $antennas \
  port_delays_set $port_delays_set] {
  puts $summary "$name $value"
}
close $summary

# Guadix-NoC timing constraints, both builds, in the library's units (ps)

set mesh_period 2600.0
set port_period 2600.0

# Port budgets, as shares of the period
set input_max_share 0.30
set input_min_share 0.04
set output_max_share 0.30
set output_min_share 0.02

# The build is told by its number of nodes. The masks mirror InitAsync and
# TgtAsync of the package configuration, bit n for node n.
set num_nodes [llength [get_ports {init_clk[*]}]]
if {$num_nodes == 16} {
  set init_async 0xa5a5
  set tgt_async 0x5a5a
} elseif {$num_nodes == 4} {
  set init_async 0x6
  set tgt_async 0x9
} else {
  error "no build with $num_nodes nodes"
}

# Bits of a flat port, by index
proc port_bits {name} {
  set bits {}
  foreach port [get_ports "$name\[*\]"] {
    set full [get_full_name $port]
    regexp {\[([0-9]+)\]$} $full -> index
    lappend bits [list $index $full]
  }
  return [lsort -integer -index 0 $bits]
}

# Bits of one node's slice of a port that holds one bundle per node
proc node_slice {name node nodes} {
  set bits [port_bits $name]
  set width [expr {[llength $bits] / $nodes}]
  set names {}
  foreach bit [lrange $bits [expr {$node * $width}] [expr {($node + 1) * $width - 1}]] {
    lappend names [lindex $bit 1]
  }
  return [get_ports $names]
}

proc port_delays {clock ins outs period} {
  global input_max_share input_min_share output_max_share output_min_share
  if {[llength $ins] > 0} {
    set_input_delay -clock $clock -max [expr {$input_max_share * $period}] $ins
    set_input_delay -clock $clock -min [expr {$input_min_share * $period}] $ins
  }
  if {[llength $outs] > 0} {
    set_output_delay -clock $clock -max [expr {$output_max_share * $period}] $outs
    set_output_delay -clock $clock -min [expr {$output_min_share * $period}] $outs
  }
}

# Mesh clock
create_clock -name clk -period $mesh_period [get_ports clk]
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_transition 20.0 [get_clocks clk]

# Endpoint clocks and port delays
set mesh_ins [get_ports {apb_psel apb_penable apb_pwrite apb_paddr[*] apb_pwdata[*] apb_pstrb[*] apb_pprot[*]}]
set mesh_outs [get_ports {apb_prdata[*] apb_pready apb_pslverr irq}]
port_delays clk $mesh_ins $mesh_outs $mesh_period

set port_clocks {}
for {set node 0} {$node < $num_nodes} {incr node} {
  foreach side {init tgt} async [list $init_async $tgt_async] {
    if {$side eq "init"} {
      set ins [node_slice init_req $node $num_nodes]
      set outs [node_slice init_rsp $node $num_nodes]
    } else {
      set ins [node_slice tgt_rsp $node $num_nodes]
      set outs [node_slice tgt_req $node $num_nodes]
    }

    if {($async >> $node) & 1} {
      set clock ${side}_clk_$node
      create_clock -name $clock -period $port_period [get_ports "${side}_clk\[$node\]"]
      set_clock_uncertainty -setup 50.0 [get_clocks $clock]
      set_clock_transition 20.0 [get_clocks $clock]
      lappend port_clocks $clock
      port_delays $clock $ins $outs $port_period
    } else {
      port_delays clk $ins $outs $mesh_period
    }
  }
}

# Every endpoint clock is unrelated to the mesh clock and to each other. The
# groups carry -allow_paths because a plain asynchronous group cuts every path
# between its clocks, and timing would then drop the bounded crossings below.
set groups [list -group [get_clocks clk]]
foreach clock $port_clocks {
  lappend groups -group [get_clocks $clock]
}
set_clock_groups -name unrelated -asynchronous -allow_paths {*}$groups

# Single-bit and reset synchronizers sample an asynchronous input
set_false_path -to [get_cells -hierarchical -filter {full_name !~ *_ptr_sync*} {*stage_q[0]*}]

# The gray pointers of each asynchronous FIFO and the entry that the read side
# takes with them must cross within one period of either clock, or the reader
# can see a pointer ahead of its data or a code with more than one bit moving.
# A target port's R and B FIFOs publish their write pointer from wr_shown_q.
# Any other path between two clocks is timed as if they were one clock.
set crossing_delay [expr {min($mesh_period, $port_period)}]
set_max_delay $crossing_delay -ignore_clock_latency \
  -from [get_cells -hierarchical {*_fifo.wr_gray_q[*]*}] -to [get_cells -hierarchical {*_fifo.u_wr_ptr_sync.stage_q[0]*}]
set_max_delay $crossing_delay -ignore_clock_latency \
  -from [get_cells -hierarchical {*_fifo.g_drop_cut.wr_shown_q[*]*}] -to [get_cells -hierarchical {*_fifo.u_wr_ptr_sync.stage_q[0]*}]
set_max_delay $crossing_delay -ignore_clock_latency \
  -from [get_cells -hierarchical {*_fifo.rd_gray_q[*]*}] -to [get_cells -hierarchical {*_fifo.u_rd_ptr_sync.stage_q[0]*}]
set_max_delay $crossing_delay -ignore_clock_latency \
  -from [get_cells -hierarchical {*_fifo.mem_q[*]*}] -to [get_cells -hierarchical {*_fifo.out_data_q[*]*}]

# Resets are asserted asynchronously and their trees are built only at
# placement, so before placement we time data pins alone.
set_false_path -from [get_ports {rst_n init_rst_n[*] tgt_rst_n[*]}]
set_false_path -to [all_registers -async_pins]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Layout units of the large build, in the library's units (ps)

set mesh_period 2600.0
set port_period 2600.0

# Shares of the period outside the unit. A link arrives from a register of the
# neighbouring router and is registered again at the far end, and the settings
# come straight from registers of the configuration unit, so these leave the
# unit most of the period. Ports between units of a tile and AXI ports can
# start or end in logic of the neighbour.
set link_share 0.15
set logic_share 0.30
set input_min_share 0.04
set output_min_share 0.02

# The design is named by a string in some timers and by an object in others
set unit [current_design]
if {![string match gx_unit_* $unit]} {
  set unit [get_name $unit]
}

proc port_delays {clock period share ports} {
  global input_min_share output_min_share
  set ins {}
  set outs {}
  foreach port [get_ports $ports] {
    if {[get_property $port direction] eq "input"} {
      lappend ins $port
    } else {
      lappend outs $port
    }
  }
  if {[llength $ins] > 0} {
    set_input_delay -clock $clock -max [expr {$share * $period}] $ins
    set_input_delay -clock $clock -min [expr {$input_min_share * $period}] $ins
  }
  if {[llength $outs] > 0} {
    set_output_delay -clock $clock -max [expr {$share * $period}] $outs
    set_output_delay -clock $clock -min [expr {$output_min_share * $period}] $outs
  }
}

proc define_clock {name period} {
  create_clock -name $name -period $period [get_ports $name]
  set_clock_uncertainty -setup 50.0 [get_clocks $name]
  set_clock_transition 20.0 [get_clocks $name]
}

define_clock clk $mesh_period

# Resets leave the reset synchronizers of the tile from registers
port_delays clk $mesh_period $link_share {rst_n}

# Ports by unit
switch $unit {
  gx_unit_router {
    port_delays clk $mesh_period $link_share {in_* out_* anchor_*}
  }
  gx_unit_local_link {
    port_delays clk $mesh_period $link_share {link_*}
    port_delays clk $mesh_period $logic_share {init_* tgt_* rob_*}
  }
  gx_unit_initiator {
    port_delays clk $mesh_period $link_share {regions* qos_* timestamp*}
    port_delays clk $mesh_period $logic_share {axi_* ep_* rd_* wr_req_* r_* b_* inj_* err*}
  }
  gx_unit_rob {
    port_delays clk $mesh_period $logic_share {rd_* wr_req_* rsp_* r_* b_*}
  }
  gx_unit_target {
    port_delays clk $mesh_period $link_share {timestamp*}
    port_delays clk $mesh_period $logic_share {ej_* axi_* r_made b_made inj_* err*}
  }
  gx_unit_cfg {
    port_delays clk $mesh_period $logic_share {apb_* irq err_events* lat_*}
    port_delays clk $mesh_period $link_share {regions* anchor_* qos_*}
  }
  gx_unit_conv_init64 - gx_unit_conv_tgt512 {
    define_clock ep_clk $port_period
    port_delays ep_clk $port_period $link_share {ep_rst_n}
    port_delays ep_clk $port_period $logic_share {port_*}
    port_delays clk $mesh_period $logic_share {axi_*}
    if {$unit eq "gx_unit_conv_init64"} {
      port_delays clk $mesh_period $logic_share {ep_in_reset ep_hold}
    } else {
      port_delays clk $mesh_period $logic_share {ep_in_reset r_made b_made}
    }

    # The port clock is unrelated to the mesh clock. The group carries
    # -allow_paths so that the bounded crossings below stay timed.
    set_clock_groups -name unrelated -asynchronous -allow_paths \
      -group [get_clocks clk] -group [get_clocks ep_clk]

    # Gray pointers and the entry read with them cross within one period
    set crossing_delay [expr {min($mesh_period, $port_period)}]
    set_max_delay $crossing_delay -ignore_clock_latency \
      -from [get_cells -hierarchical {*_fifo?wr_gray_q*}] \
      -to [get_cells -hierarchical {*_fifo?u_wr_ptr_sync?stage_q*0*}]
    set_max_delay $crossing_delay -ignore_clock_latency \
      -from [get_cells -hierarchical {*_fifo?rd_gray_q*}] \
      -to [get_cells -hierarchical {*_fifo?u_rd_ptr_sync?stage_q*0*}]
    set_max_delay $crossing_delay -ignore_clock_latency \
      -from [get_cells -hierarchical {*_fifo?mem_q*}] \
      -to [get_cells -hierarchical {*_fifo?out_data_q*}]
  }
  default {
    error "no constraints for unit $unit"
  }
}

# Single-bit and reset synchronizers sample an asynchronous input
set sync_firsts [get_cells -quiet -hierarchical -filter {full_name !~ *_ptr_sync*} {*stage_q*0*}]
if {[llength $sync_firsts] > 0} {
  set_false_path -to $sync_firsts
}

# Resets are not buffered before placement, so we time data pins alone until
# the clock tree stage lifts these two exceptions
set_false_path -from [get_ports -quiet {rst_n ep_rst_n}]
set_false_path -to [all_registers -async_pins]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Time the reset trees from here on. Placement has buffered them, so the two
# exceptions of the constraints that kept them out of timing are lifted.
unset_path_exceptions -from [get_ports -quiet {rst_n ep_rst_n}]
unset_path_exceptions -to [all_registers -async_pins]

# Outputs whose every receiver is another mesh unit of the tile. The
# initiator's and the target's side towards their converters, the reorder
# buffer's R and B (which pass the initiator into the converter), the
# converters' port sides and the APB and irq outputs are left out.
set unit [current_design]
switch $unit {
  gx_unit_router {
    set mesh_outputs {in_rev* out_*}
  }
  gx_unit_local_link {
    set mesh_outputs {init_inj_ready* tgt_inj_ready* link_* tgt_ej_* rob_rsp_*}
  }
  gx_unit_initiator {
    set mesh_outputs {rd_* wr_req_* r_id_table* b_id_table* r_ready b_ready inj_* err*}
  }
  gx_unit_rob {
    set mesh_outputs {rd_* wr_req_* rsp_credit*}
  }
  gx_unit_target {
    set mesh_outputs {ej_credit* inj_* err* ar_loaded* aw_loaded* w_owed}
  }
  gx_unit_cfg {
    set mesh_outputs {regions* anchor_* qos_*}
  }
  gx_unit_conv_init64 {
    set mesh_outputs {axi_req* ep_in_reset}
  }
  gx_unit_conv_tgt512 {
    set mesh_outputs {axi_rsp* ar_room aw_room ep_in_reset r_made b_made port_lost}
  }
  default {
    error "no mesh outputs listed for unit $unit"
  }
}

# Registers on clk whose asynchronous pins are driven by rst_n alone. With
# without_reset set, registers with no driven asynchronous pin count too.
proc mesh_registers {without_reset} {
  set reset_name [get_full_name [get_ports rst_n]]
  set cleared {}
  set foreign {}
  foreach pin [all_registers -clock clk -async_pins] {
    set cell [get_full_name [get_cells -of_objects $pin]]
    set starts [lmap start [get_fanin -to $pin -startpoints_only -flat] {get_full_name $start}]
    if {$starts eq [list $reset_name]} {
      dict set cleared $cell 1
    } elseif {$starts ne [list [get_full_name $pin]]} {
      dict set foreign $cell 1
    }
  }

  set registers {}
  foreach cell [all_registers -clock clk -edge_triggered] {
    set name [get_full_name $cell]
    if {![dict exists $foreign $name] && ($without_reset || [dict exists $cleared $name])} {
      lappend registers $cell
    }
  }
  return $registers
}

proc data_pins_of {registers} {
  set chosen {}
  foreach cell $registers {
    dict set chosen [get_full_name $cell] 1
  }
  set async {}
  foreach pin [all_registers -clock clk -async_pins] {
    dict set async [get_full_name $pin] 1
  }
  set pins {}
  foreach pin [all_registers -clock clk -data_pins] {
    if {![dict exists $async [get_full_name $pin]] &&
        [dict exists $chosen [get_full_name [get_cells -of_objects $pin]]]} {
      lappend pins $pin
    }
  }
  return $pins
}

# Mesh endpoints of the reset's assertion. Every register of a mesh unit is in
# the mesh domain, and one without a reset holds an arbitrary value after any
# mesh reset. A converter's port side reads some of its mesh registers without
# a reset, so there only registers that rst_n clears count.
set without_reset [expr {$unit ni {gx_unit_conv_init64 gx_unit_conv_tgt512}}]
set mesh_ends [concat [data_pins_of [mesh_registers $without_reset]] \
  [get_ports -quiet $mesh_outputs -filter "direction == output"]]

# The mesh reset falls just after a clock edge and the registers it clears
# change within that cycle, so paths through their clear arcs are timed from
# here on. They stay out of timing where they end in the mesh domain, which is
# in reset with them. Paths into the converters' port sides, the NoC's AXI
# ports and the APB and irq outputs keep their setup and hold checks.
source [file join [file dirname [info script]] gx_units_clear_arcs.tcl]
set clear_outputs [all_registers -output_pins]
if {[llength $mesh_ends] > 0} {
  set_false_path -from [get_ports rst_n] -through $clear_outputs -to $mesh_ends
}

# A port reset is asserted asynchronously and only its release is timed
if {[llength [get_ports -quiet ep_rst_n]] > 0} {
  set_false_path -from [get_ports ep_rst_n] -through $clear_outputs
}

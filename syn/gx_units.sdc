# Layout units of the large build, in the library's units (ps)

set mesh_period 2600.0
set port_period 2600.0

# Shares of the period outside the unit. A port between units that starts at
# a register of one and ends at a register of the other gets the link share
# on both sides. The AXI and APB ports of the NoC leave the outside its share
# of the top-level constraints. The listed exceptions of the tile
# specification's timing section take their own shares below.
set link_share 0.15
set outside_share 0.30
set input_min_share 0.04
set output_min_share 0.02

# The converter's AR and AW payload reaches the initiator at this share
set init_axreq_share 0.25

# Listed exceptions, as the share that the table gives each side. A port's
# delay is the rest of the period, so the two sides of a boundary never get
# more than the table adds up to. Where a path crosses a unit, as the
# ejection link crosses the local link and the reservation crosses the
# reorder buffer, the unit takes its input at the driver's share.
set inj_ready_link_share 0.30
set inj_ready_taker_share 0.65
set flit_link_share 0.35
set flit_router_share 0.63
set ejection_router_share 0.55
set ejection_link_share 0.05
set ejection_taker_share 0.38
set axready_init_share 0.90
set axready_conv_share 0.08
set reserve_fields_share 0.25
set reserve_ready_share 0.35
set reserve_taker_share 0.35
set fast_init_share 0.85
set fast_rob_share 0.10
set wr_ready_rob_share 0.20
set wr_ready_init_share 0.75
set grant_possible_init_share 0.60
set grant_possible_rob_share 0.35
set aw_load_target_share 0.40
set aw_load_conv_share 0.55

# The design is named by a string in some timers and by an object in others
set unit [current_design]
if {![string match gx_unit_* $unit]} {
  set unit [get_name $unit]
}

proc port_delays {clock period share ports} {
  global input_min_share output_min_share
  set ins {}
  set outs {}
  foreach port [get_ports -quiet $ports] {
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

# Bits lo to hi of a flattened port, by name
proc port_slice {name lo hi} {
  set names {}
  foreach port [get_ports -quiet "$name\[*\]"] {
    set full [get_full_name $port]
    if {[regexp {\[([0-9]+)\]$} $full -> index] && $index >= $lo && $index <= $hi} {
      lappend names $full
    }
  }
  return $names
}

proc define_clock {name period} {
  create_clock -name $name -period $period [get_ports $name]
  set_clock_uncertainty -setup 50.0 [get_clocks $name]
  set_clock_transition 20.0 [get_clocks $name]
}

# Field offsets of the 256-bit AXI bundles, from bit 0 up. AR and AW are 73
# bits each. The request bundle is r_ready, ar_valid, ar, b_ready, w_valid, w
# (289 bits), aw_valid, aw. The response bundle is r (267 bits), r_valid,
# ar_ready, b (10 bits), b_valid, w_ready, aw_ready.
set ax_bits 73
set req_ar_lo 2
set req_ar_hi [expr {$req_ar_lo + $ax_bits - 1}]
set req_aw_lo [expr {$req_ar_hi + 1 + 2 + 289 + 1}]
set req_aw_hi [expr {$req_aw_lo + $ax_bits - 1}]
set rsp_ar_ready 268
set rsp_aw_ready 281

# Ports of router port 4 (local) in the router's per-port arrays
proc local_slice {name} {
  set bits [llength [get_ports -quiet "$name\[*\]"]]
  set width [expr {$bits / 5}]
  return [port_slice $name [expr {4 * $width}] [expr {5 * $width - 1}]]
}

define_clock clk $mesh_period

# Resets leave the reset synchronizers of the tile from registers
port_delays clk $mesh_period $link_share {rst_n}

# Ports by unit. Each unit gets the link share first, and the exceptions
# then replace it on their own ports.
switch $unit {
  gx_unit_router {
    port_delays clk $mesh_period $link_share {in_* out_* anchor_*}
    port_delays clk $mesh_period [expr {1.0 - $flit_router_share}] \
      [concat [local_slice in_ctl] [local_slice in_payload]]
    port_delays clk $mesh_period [expr {1.0 - $ejection_router_share}] \
      [concat [local_slice out_ctl] [local_slice out_payload]]
  }
  gx_unit_local_link {
    port_delays clk $mesh_period $link_share {init_* tgt_* rob_* link_*}
    port_delays clk $mesh_period [expr {1.0 - $inj_ready_link_share}] \
      {init_inj_ready* tgt_inj_ready*}
    port_delays clk $mesh_period [expr {1.0 - $flit_link_share}] {link_inj_ctl* link_inj_payload*}
    port_delays clk $mesh_period $ejection_router_share {link_ej_ctl* link_ej_payload*}
    port_delays clk $mesh_period [expr {1.0 - $ejection_router_share - $ejection_link_share}] \
      {tgt_ej_ctl* tgt_ej_payload* rob_rsp_ctl* rob_rsp_payload*}
  }
  gx_unit_initiator {
    port_delays clk $mesh_period $link_share \
      {regions* qos_* timestamp* axi_* ep_* rd_* wr_req_* r_* b_* inj_* err*}
    port_delays clk $mesh_period $init_axreq_share \
      [concat [port_slice axi_req $req_ar_lo $req_ar_hi] [port_slice axi_req $req_aw_lo $req_aw_hi]]
    port_delays clk $mesh_period [expr {1.0 - $axready_init_share}] \
      [concat [port_slice axi_rsp $rsp_ar_ready $rsp_ar_ready] \
         [port_slice axi_rsp $rsp_aw_ready $rsp_aw_ready]]
    port_delays clk $mesh_period [expr {1.0 - $reserve_fields_share}] \
      {rd_req_valid rd_req_id* rd_req_crit rd_req_first rd_req_last rd_req_decerr rd_req_beats_m1*}
    port_delays clk $mesh_period [expr {1.0 - $reserve_taker_share}] {rd_req_ready}
    port_delays clk $mesh_period [expr {1.0 - $fast_init_share}] {rd_fast_*}
    port_delays clk $mesh_period [expr {1.0 - $grant_possible_init_share}] {rd_grant_possible}
    port_delays clk $mesh_period [expr {1.0 - $wr_ready_init_share}] {wr_req_ready}
    port_delays clk $mesh_period [expr {1.0 - $inj_ready_taker_share}] {inj_ready*}
  }
  gx_unit_rob {
    port_delays clk $mesh_period $link_share {rd_* wr_req_* r_* b_*}
    port_delays clk $mesh_period $reserve_fields_share \
      {rd_req_valid rd_req_id* rd_req_crit rd_req_first rd_req_last rd_req_decerr rd_req_beats_m1*}
    port_delays clk $mesh_period [expr {1.0 - $reserve_fields_share - $reserve_ready_share}] \
      {rd_req_ready}
    port_delays clk $mesh_period [expr {1.0 - $fast_rob_share}] {rd_fast_*}
    port_delays clk $mesh_period [expr {1.0 - $grant_possible_rob_share}] {rd_grant_possible}
    port_delays clk $mesh_period [expr {1.0 - $wr_ready_rob_share}] {wr_req_ready}
    port_delays clk $mesh_period [expr {1.0 - $ejection_taker_share}] {rsp_ctl* rsp_payload*}
    port_delays clk $mesh_period $link_share {rsp_credit*}
  }
  gx_unit_target {
    port_delays clk $mesh_period $link_share \
      {timestamp* ej_credit* axi_* ar_* aw_room r_made b_made ep_in_reset inj_* err* port_lost w_owed}
    port_delays clk $mesh_period [expr {1.0 - $aw_load_target_share}] {aw_loaded*}
    port_delays clk $mesh_period [expr {1.0 - $ejection_taker_share}] {ej_ctl* ej_payload*}
    port_delays clk $mesh_period [expr {1.0 - $inj_ready_taker_share}] {inj_ready*}
  }
  gx_unit_cfg {
    port_delays clk $mesh_period $outside_share {apb_* irq}
    port_delays clk $mesh_period $link_share \
      {err_events* err_unknown* lat_* regions* anchor_* qos_*}
  }
  gx_unit_conv_init64 - gx_unit_conv_tgt512 {
    define_clock ep_clk $port_period
    port_delays ep_clk $port_period $link_share {ep_rst_n}
    port_delays ep_clk $port_period $outside_share {port_*}
    port_delays clk $mesh_period $link_share {axi_* ep_in_reset ep_hold r_made b_made}
    port_delays clk $mesh_period $link_share {ar_beat_size* aw_beat_size* ar_room aw_room}
    port_delays clk $mesh_period $link_share {ar_loaded* w_owed port_lost}
    port_delays clk $mesh_period [expr {1.0 - $aw_load_conv_share}] {aw_loaded*}
    if {$unit eq "gx_unit_conv_init64"} {
      port_delays clk $mesh_period [expr {1.0 - $axready_conv_share}] \
        [concat [port_slice axi_rsp $rsp_ar_ready $rsp_ar_ready] \
           [port_slice axi_rsp $rsp_aw_ready $rsp_aw_ready]]
    }

    # The port clock is unrelated to the mesh clock. The group carries
    # -allow_paths so that the bounded crossings below stay timed.
    set_clock_groups -name unrelated -asynchronous -allow_paths \
      -group [get_clocks clk] -group [get_clocks ep_clk]

    # Gray pointers and the entry read with them cross within one period. A
    # target's R and B FIFOs publish their write pointer from wr_shown_q.
    set crossing_delay [expr {min($mesh_period, $port_period)}]
    set_max_delay $crossing_delay -ignore_clock_latency \
      -from [get_cells -hierarchical {*_fifo?wr_gray_q*}] \
      -to [get_cells -hierarchical {*_fifo?u_wr_ptr_sync?stage_q*0*}]
    set_max_delay $crossing_delay -ignore_clock_latency \
      -from [get_cells -hierarchical {*_fifo?g_drop_cut?wr_shown_q*}] \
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

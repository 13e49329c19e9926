// Network latency probe on a router's local output
//
// We keep the timestamp and source of each VC's packet from its head and, when
// its tail leaves the router, report the tail cycle minus the head's timestamp,
// modulo 2**16, to the configuration unit two cycles later. The link and the
// mesh timestamp are registered first, because the link comes straight from the
// router's crossbar and the timestamp from one counter for the whole mesh.
module gx_cfg_lat
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic         [TimestampWidth-1:0] timestamp,
  // router local output
  input  gx_flit_ctl_t                      ej_ctl,
  input  gx_head_t                          ej_head,
  // sample
  output logic                              lat_valid,
  output logic                              lat_crit,
  output logic                              lat_response,
  output logic         [     NodeWidth-1:0] lat_source,
  output logic         [TimestampWidth-1:0] lat_cycles
);

  // Only the timestamp and source of a head are read here
  /* verilator lint_off UNUSEDSIGNAL */
  gx_head_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head = ej_head;

  // Link and timestamp registers
  // The tail's cycle is kept as the timestamp registered beside it, so the
  // latency comes out as before, one cycle later.
  gx_flit_ctl_t                      link_ctl_q;
  logic         [TimestampWidth-1:0] link_stamp_q;
  logic         [     NodeWidth-1:0] link_source_q;
  logic         [TimestampWidth-1:0] now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_ctl_q    <= '0;
      link_stamp_q  <= '0;
      link_source_q <= '0;
      now_q         <= '0;
    end else begin
      link_ctl_q <= ej_ctl;
      now_q      <= timestamp;
      if (ej_ctl.valid && ej_ctl.head) begin
        link_stamp_q  <= head.timestamp;
        link_source_q <= NodeWidth'(head.src_y * Cfg.MeshX + head.src_x);
      end
    end
  end

  // Head fields per VC
  logic [NumVcs-1:0][TimestampWidth-1:0] stamp_q;
  logic [NumVcs-1:0][     NodeWidth-1:0] source_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q  <= '0;
      source_q <= '0;
    end else if (link_ctl_q.valid && link_ctl_q.head) begin
      stamp_q[link_ctl_q.vc]  <= link_stamp_q;
      source_q[link_ctl_q.vc] <= link_source_q;
    end
  end

  // Sample on the tail, from the head itself for a one-flit packet
  logic [TimestampWidth-1:0] tail_stamp;
  logic [     NodeWidth-1:0] tail_source;

  assign tail_stamp  = link_ctl_q.head ? link_stamp_q : stamp_q[link_ctl_q.vc];
  assign tail_source = link_ctl_q.head ? link_source_q : source_q[link_ctl_q.vc];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_valid    <= 1'b0;
      lat_crit     <= 1'b0;
      lat_response <= 1'b0;
      lat_source   <= '0;
      lat_cycles   <= '0;
    end else begin
      lat_valid <= link_ctl_q.valid && link_ctl_q.tail;
      if (link_ctl_q.valid && link_ctl_q.tail) begin
        lat_crit     <= gx_vc_is_crit(link_ctl_q.vc);
        lat_response <= link_ctl_q.vc[1];
        lat_source   <= tail_source;
        lat_cycles   <= now_q - tail_stamp;
      end
    end
  end

`ifndef SYNTHESIS
  // One packet per VC at a time, so a head never finds a packet still open
  logic [NumVcs-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (ej_ctl.valid) begin
      open_q[ej_ctl.vc] <= !ej_ctl.tail;
    end
  end

  head_on_closed_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_ctl.valid && ej_ctl.head |-> !open_q[ej_ctl.vc]);

  body_on_open_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_ctl.valid && !ej_ctl.head |-> open_q[ej_ctl.vc]);

  // The latency as read off the link in the tail's own cycle, against the sample two cycles on
  logic [        NumVcs-1:0][TimestampWidth-1:0] head_stamp_q;
  logic [TimestampWidth-1:0]                     link_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_stamp_q <= '0;
    else if (ej_ctl.valid && ej_ctl.head) head_stamp_q[ej_ctl.vc] <= head.timestamp;
  end

  assign link_cycles = timestamp - (ej_ctl.head ? head.timestamp : head_stamp_q[ej_ctl.vc]);

  latency_as_on_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_ctl.valid && ej_ctl.tail |-> ##2 lat_valid && lat_cycles == $past(
      link_cycles, 2
  ));
`endif

endmodule

// Network latency probe on a router's local output
//
// We keep the timestamp and source of each VC's packet from its head and, when
// its tail leaves the router, report the tail cycle minus the head's timestamp,
// modulo 2**16, to the configuration unit one cycle later.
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

  // Head fields per VC
  logic [   NumVcs-1:0][TimestampWidth-1:0] stamp_q;
  logic [   NumVcs-1:0][     NodeWidth-1:0] source_q;

  logic [NodeWidth-1:0]                     head_source;

  assign head_source = NodeWidth'(head.src_y * Cfg.MeshX + head.src_x);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q  <= '0;
      source_q <= '0;
    end else if (ej_ctl.valid && ej_ctl.head) begin
      stamp_q[ej_ctl.vc]  <= head.timestamp;
      source_q[ej_ctl.vc] <= head_source;
    end
  end

  // Sample on the tail, from the head itself for a one-flit packet
  logic [TimestampWidth-1:0] tail_stamp;
  logic [     NodeWidth-1:0] tail_source;

  assign tail_stamp  = ej_ctl.head ? head.timestamp : stamp_q[ej_ctl.vc];
  assign tail_source = ej_ctl.head ? head_source : source_q[ej_ctl.vc];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_valid    <= 1'b0;
      lat_crit     <= 1'b0;
      lat_response <= 1'b0;
      lat_source   <= '0;
      lat_cycles   <= '0;
    end else begin
      lat_valid <= ej_ctl.valid && ej_ctl.tail;
      if (ej_ctl.valid && ej_ctl.tail) begin
        lat_crit     <= gx_vc_is_crit(ej_ctl.vc);
        lat_response <= ej_ctl.vc[1];
        lat_source   <= tail_source;
        lat_cycles   <= timestamp - tail_stamp;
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
`endif

endmodule

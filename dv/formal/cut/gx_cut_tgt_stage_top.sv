// R and B stages of a mesh-clock target port, with handshakes cut by the port reset
module gx_cut_tgt_stage_top
  import gx_conv_tgt_stage_torn_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  // port reset and the mesh side's view of it
  input logic                fall,
  input logic                late,
  input logic                sample,
  input logic                rise,
  input logic                sync_late,
  input logic                reopen,
  // subordinate, and what it drives once its reset has cut the handshake
  input logic                r_offer,
  input logic [  RWidth-1:0] r_payload,
  input logic [  RWidth-1:0] r_payload_after,
  input logic                b_offer,
  input logic [  BWidth-1:0] b_payload,
  input logic [  BWidth-1:0] b_payload_after,
  // converter
  input logic                r_take,
  input logic                b_take,
  input logic [PickBits-1:0] pick
);

  logic              up;
  logic              live;
  logic              up_at_edge;
  logic              tear;
  logic              port_up;
  logic              r_ready;
  logic              r_load;
  logic              b_ready;
  logic              b_load;
  logic              r_valid;
  logic              r_pop;
  logic [RWidth-1:0] r_head;
  logic              b_valid;
  logic              b_pop;
  logic [BWidth-1:0] b_head;

  gx_cut_port port (
    .clk,
    .fall,
    .late,
    .sample,
    .rise,
    .sync_late,
    .reopen,
    .up,
    .live,
    .up_at_edge,
    .tear,
    .port_up
  );

  // Handshakes, RREADY and BREADY gated by up
  assign r_load = r_offer && up_at_edge && r_ready;
  assign b_load = b_offer && up_at_edge && b_ready;
  assign r_pop = r_valid && r_take;
  assign b_pop = b_valid && b_take;

  gx_conv_tgt_stage_torn stage (
    .clk,
    .rst_n,
    .live,
    .port_up,
    .mesh_open       (),
    .rsp_clear       (),
    .in_r_valid      (r_load),
    .in_r_ready      (r_ready),
    .in_r            (r_payload),
    .in_b_valid      (b_load),
    .in_b_ready      (b_ready),
    .in_b            (b_payload),
    .out_r_valid     (r_valid),
    .out_r_full      (),
    .out_r_ready     (r_take),
    .out_r           (r_head),
    .out_b_valid     (b_valid),
    .out_b_full      (),
    .out_b_ready     (b_take),
    .out_b           (b_head),
    .in_r_valid_after(1'b0),
    .in_r_after      (r_payload_after),
    .in_b_valid_after(1'b0),
    .in_b_after      (b_payload_after),
    .tear,
    .pick
  );

  gx_cut_ref #(
    .Width(RWidth),
    .Depth(2)
  ) r_reference (
    .clk,
    .rst_n,
    .live,
    .push     (r_load && !tear),
    .push_data(r_payload),
    .shown    (r_valid),
    .head     (r_head),
    .pop      (r_pop)
  );

  gx_cut_ref #(
    .Width(BWidth),
    .Depth(2)
  ) b_reference (
    .clk,
    .rst_n,
    .live,
    .push     (b_load && !tear),
    .push_data(b_payload),
    .shown    (b_valid),
    .head     (b_head),
    .pop      (b_pop)
  );

endmodule

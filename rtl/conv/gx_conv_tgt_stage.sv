// Response stages of a target port on the mesh clock
//
// B and R beats are taken into two-entry stages first, because the return-ID
// lookups of the target and of the read converter do not fit behind the port's
// input delay. A port reset can cut a push in the middle of a cycle, so each
// push reaches one valid flop only, and the free entry stores the port's beat
// in every cycle. A beat taken at an edge after which the port reset falls
// within half a cycle is dropped again. Responses received before a port reset
// are still handed over, so the port counts as in reset until both stages are
// empty.
module gx_conv_tgt_stage #(
  parameter int unsigned RWidth = 8,
  parameter int unsigned BWidth = 8
) (
  input  logic              clk,
  input  logic              rst_n,
  // port reset not seen at the last falling edge
  input  logic              live,
  // the port as the mesh side sees it, from the reset handshake
  input  logic              port_up,
  output logic              mesh_open,
  output logic              rsp_clear,
  // from the port
  input  logic              in_r_valid,
  output logic              in_r_ready,
  input  logic [RWidth-1:0] in_r,
  input  logic              in_b_valid,
  output logic              in_b_ready,
  input  logic [BWidth-1:0] in_b,
  // to the converter
  output logic              out_r_valid,
  output logic              out_r_full,
  input  logic              out_r_ready,
  output logic [RWidth-1:0] out_r,
  output logic              out_b_valid,
  output logic              out_b_full,
  input  logic              out_b_ready,
  output logic [BWidth-1:0] out_b
);

  // Each stage takes its push with one valid flop, so a push that a port
  // reset cuts is taken whole or not at all. The R front is always the same
  // register, with no read select, because its ID reaches the read
  // converter's queue state in the same cycle.
  logic       r_push;
  logic       r_pop;
  logic [1:0] r_count;
  logic [1:0] r_held;
  logic       b_push;
  logic       b_pop;
  logic [1:0] b_count;
  logic [1:0] b_held;

  assign r_push = in_r_valid && in_r_ready;
  assign r_pop  = out_r_valid && out_r_ready;
  assign b_push = in_b_valid && in_b_ready;
  assign b_pop  = out_b_valid && out_b_ready;

  gx_load_buf #(
    .Depth(2),
    .Width(RWidth)
  ) u_r_stage (
    .clk       (clk),
    .rst_n     (rst_n),
    .live      (live),
    .store_data(in_r),
    .load      (r_push),
    .pop       (r_pop),
    .valid     (out_r_valid),
    .head      (out_r),
    .count     (r_count),
    .held_count(r_held)
  );

  gx_load_buf #(
    .Depth(2),
    .Width(BWidth)
  ) u_b_stage (
    .clk       (clk),
    .rst_n     (rst_n),
    .live      (live),
    .store_data(in_b),
    .load      (b_push),
    .pop       (b_pop),
    .valid     (out_b_valid),
    .head      (out_b),
    .count     (b_count),
    .held_count(b_held)
  );

  // A head that is hidden in this cycle still counts as there for the
  // response selects, which keeps live off the ID lookups behind them
  assign out_r_full = r_count != 2'd0;
  assign out_b_full = b_count != 2'd0;

  assign in_r_ready = r_count != 2'd2;
  assign in_b_ready = b_count != 2'd2;

  // Beats staged before a port reset, or while the mesh side sees the port
  // down, stay stale until their stage is empty. The push must not reach a
  // second flop here, so we register only whether the port was down, and the
  // stage's valid bits tell whether anything is left.
  logic b_down_q;
  logic r_down_q;
  logic b_kept;
  logic r_kept;
  logic b_stale;
  logic r_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_down_q <= 1'b0;
      r_down_q <= 1'b0;
    end else begin
      b_down_q <= b_kept || !port_up;
      r_down_q <= r_kept || !port_up;
    end
  end

  assign b_kept    = b_down_q && out_b_full;
  assign r_kept    = r_down_q && out_r_full;

  // A beat staged while the port is down counts until its stage is empty,
  // also in the cycle in which it is hidden before its drop. That keeps live
  // off the flush of the answers, which reaches every tracker slot, and
  // mesh_open leaves those beats out to keep live off the request side too.
  assign b_stale   = b_kept || (!port_up && out_b_full);
  assign r_stale   = r_kept || (!port_up && out_r_full);
  assign mesh_open = port_up && !b_kept && !r_kept;
  assign rsp_clear = !r_stale && !b_stale;

`ifndef SYNTHESIS
  // verilog_format: off
  out_r_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_r_valid && !out_r_ready |=> out_r_valid && $stable(out_r));

  out_b_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_b_valid && !out_b_ready |=> out_b_valid && $stable(out_b));

  // A beat pushed into an empty R stage, or behind a front that leaves, is
  // the front next cycle
  r_push_front : assert property (@(posedge clk) disable iff (!rst_n)
      r_push && r_count == 2'(r_pop) |=> out_r == $past(in_r));

  stale_only_after_reset : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(r_kept) || $rose(b_kept) |-> $past(!port_up));

  // A beat pushed while the port is down or behind stale beats is stale, and
  // so is one left behind them
  r_stale_kept : assert property (@(posedge clk) disable iff (!rst_n)
      (r_kept || !port_up) && (r_held > 2'(r_pop) || r_push) |=> r_kept);

  b_stale_kept : assert property (@(posedge clk) disable iff (!rst_n)
      (b_kept || !port_up) && (b_held > 2'(b_pop) || b_push) |=> b_kept);

  r_stale_ends : assert property (@(posedge clk) disable iff (!rst_n)
      !r_kept && port_up |=> !r_kept);

  b_stale_ends : assert property (@(posedge clk) disable iff (!rst_n)
      !b_kept && port_up |=> !b_kept);
  // verilog_format: on
`endif

endmodule

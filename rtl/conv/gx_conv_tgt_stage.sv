// Response stages of a target port on the mesh clock
//
// B and R beats are taken into two-entry stages first, because the return-ID
// lookups of the target and of the read converter do not fit behind the port's
// input delay. A port reset can cut a push in the middle of a cycle, so each
// push reaches one valid flop only, and the free entry stores the port's beat
// in every cycle. Responses received before a port reset are still handed
// over, so the port counts as in reset until both stages are empty.
module gx_conv_tgt_stage #(
  parameter int unsigned RWidth = 8,
  parameter int unsigned BWidth = 8
) (
  input  logic              clk,
  input  logic              rst_n,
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
  input  logic              out_r_ready,
  output logic [RWidth-1:0] out_r,
  output logic              out_b_valid,
  input  logic              out_b_ready,
  output logic [BWidth-1:0] out_b
);

  // Entry 0 is the front. Every entry left after this cycle's pop moves up, and
  // the first free place after them takes the port's beat, whether or not the
  // beat is pushed. The number held after the pop is known from the mesh side
  // alone, so it picks the one valid bit that the push sets.
  logic [1:0][RWidth-1:0] r_entry_q;
  logic [1:0]             r_valid_q;
  logic [1:0]             r_held;
  logic                   r_push;
  logic                   r_pop;
  logic [1:0][BWidth-1:0] b_entry_q;
  logic [1:0]             b_valid_q;
  logic [1:0]             b_held;
  logic                   b_push;
  logic                   b_pop;

  assign in_r_ready  = !r_valid_q[1];
  assign r_push      = in_r_valid && in_r_ready;
  assign r_pop       = out_r_valid && out_r_ready;
  assign out_r_valid = r_valid_q[0];
  assign out_r       = r_entry_q[0];
  assign r_held      = r_pop ? {1'b0, r_valid_q[1]} : r_valid_q;

  assign in_b_ready  = !b_valid_q[1];
  assign b_push      = in_b_valid && in_b_ready;
  assign b_pop       = out_b_valid && out_b_ready;
  assign out_b_valid = b_valid_q[0];
  assign out_b       = b_entry_q[0];
  assign b_held      = b_pop ? {1'b0, b_valid_q[1]} : b_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= '0;
      b_valid_q <= '0;
    end else begin
      r_valid_q[0] <= r_held[0] || r_push;
      r_valid_q[1] <= r_held[1] || (r_held[0] && r_push);
      b_valid_q[0] <= b_held[0] || b_push;
      b_valid_q[1] <= b_held[1] || (b_held[0] && b_push);
    end
  end

  always_ff @(posedge clk) begin
    if (!r_held[0]) r_entry_q[0] <= in_r;
    else if (r_pop) r_entry_q[0] <= r_entry_q[1];
    if (!r_held[1]) r_entry_q[1] <= in_r;

    if (!b_held[0]) b_entry_q[0] <= in_b;
    else if (b_pop) b_entry_q[0] <= b_entry_q[1];
    if (!b_held[1]) b_entry_q[1] <= in_b;
  end

  // Beats staged before a port reset
  logic b_stale_q;
  logic r_stale_q;
  logic b_stale;
  logic r_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_stale_q <= 1'b0;
      r_stale_q <= 1'b0;
    end else begin
      b_stale_q <= (b_held[0] || b_push) && (b_stale_q || !port_up);
      r_stale_q <= (r_held[0] || r_push) && (r_stale_q || !port_up);
    end
  end

  assign b_stale   = b_stale_q || (!port_up && out_b_valid);
  assign r_stale   = r_stale_q || (!port_up && out_r_valid);
  assign mesh_open = port_up && !b_stale && !r_stale;
  assign rsp_clear = !r_stale && !b_stale;

`ifndef SYNTHESIS
  // verilog_format: off
  r_valid_packed : assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q[1] |-> r_valid_q[0]);

  b_valid_packed : assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q[1] |-> b_valid_q[0]);

  out_r_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_r_valid && !out_r_ready |=> out_r_valid && $stable(out_r));

  out_b_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_b_valid && !out_b_ready |=> out_b_valid && $stable(out_b));

  // A beat pushed behind one that stays is the second entry next cycle
  r_push_behind : assert property (@(posedge clk) disable iff (!rst_n)
      r_push && r_held[0] |=> r_valid_q[1] && r_entry_q[1] == $past(in_r));

  r_push_front : assert property (@(posedge clk) disable iff (!rst_n)
      r_push && !r_held[0] |=> r_entry_q[0] == $past(in_r));

  stale_only_after_reset : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(r_stale_q) || $rose(b_stale_q) |-> $past(!port_up));
  // verilog_format: on
`endif

endmodule

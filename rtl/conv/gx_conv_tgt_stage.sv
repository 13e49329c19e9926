// Response stages of a target port on the mesh clock
//
// B and R beats are taken into two-entry stages first, because the return-ID
// lookups of the target and of the read converter do not fit behind the port's
// input delay. The port reset is brought onto the mesh clock here. Responses
// received before a port reset are still handed over, so the port counts as
// in reset until both stages are empty.
module gx_conv_tgt_stage #(
  parameter int unsigned RWidth = 8,
  parameter int unsigned BWidth = 8
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              ep_rst_n,
  // port state on the mesh clock
  output logic              ep_live,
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

  logic b_stale;
  logic r_stale;

  gx_rst_sync #(
    .Stages(2)
  ) u_ep_rst (
    .clk       (clk),
    .rst_n     (ep_rst_n),
    .sync_rst_n(ep_live)
  );

  assign mesh_open = ep_live && !b_stale && !r_stale;
  assign rsp_clear = !r_stale && !b_stale;

  // Stages
  logic       b_push;
  logic       b_pop;
  logic       b_stage_full;
  logic [1:0] b_stage_count;
  logic [1:0] b_stage_next;
  logic       b_stale_q;
  logic       r_push;
  logic       r_pop;
  logic       r_stage_full;
  logic [1:0] r_stage_count;
  logic [1:0] r_stage_next;
  logic       r_stale_q;

  assign b_push = in_b_valid && in_b_ready;
  assign b_pop  = out_b_valid && out_b_ready;
  assign r_push = in_r_valid && in_r_ready;
  assign r_pop  = out_r_valid && out_r_ready;

  gx_fifo #(
    .Depth(2),
    .Width(BWidth)
  ) u_b_stage (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (b_push),
    .push_data(in_b),
    .pop      (b_pop),
    .valid    (out_b_valid),
    .front    (out_b),
    .full     (b_stage_full),
    .count    (b_stage_count)
  );

  // The R front is always the same register, with no read select, because
  // its ID reaches the read converter's queue state in the same cycle
  logic [1:0][RWidth-1:0] r_entry_q;
  logic [1:0]             r_count_q;

  assign out_r_valid   = r_count_q != '0;
  assign out_r         = r_entry_q[0];
  assign r_stage_full  = r_count_q == 2'd2;
  assign r_stage_count = r_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_count_q <= '0;
    else r_count_q <= r_stage_next;
  end

  always_ff @(posedge clk) begin
    if (r_pop) r_entry_q[0] <= r_entry_q[1];
    if (r_push) begin
      if (r_count_q == 2'd0 || (r_count_q == 2'd1 && r_pop)) r_entry_q[0] <= in_r;
      else r_entry_q[1] <= in_r;
    end
  end

  assign in_b_ready   = !b_stage_full;
  assign in_r_ready   = !r_stage_full;
  assign b_stage_next = b_stage_count + 2'(b_push) - 2'(b_pop);
  assign r_stage_next = r_stage_count + 2'(r_push) - 2'(r_pop);

  // Beats staged before a port reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_stale_q <= 1'b0;
      r_stale_q <= 1'b0;
    end else begin
      b_stale_q <= b_stage_next != '0 && (b_stale_q || !ep_live);
      r_stale_q <= r_stage_next != '0 && (r_stale_q || !ep_live);
    end
  end

  assign b_stale = b_stale_q || (!ep_live && out_b_valid);
  assign r_stale = r_stale_q || (!ep_live && out_r_valid);

`ifndef SYNTHESIS
  // verilog_format: off
  r_count_in_range : assert property (@(posedge clk) disable iff (!rst_n)
      r_count_q <= 2'd2);

  out_r_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_r_valid && !out_r_ready |=> out_r_valid && $stable(out_r));

  out_b_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_b_valid && !out_b_ready |=> out_b_valid && $stable(out_b));

  stale_only_after_reset : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(r_stale_q) || $rose(b_stale_q) |-> $past(!ep_live));
  // verilog_format: on
`endif

endmodule

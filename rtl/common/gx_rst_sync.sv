// Reset synchronizer, released synchronously and asserted either way
module gx_rst_sync #(
  parameter int unsigned Stages = 2,
  // Set, the output also falls only after Stages rising edges of clk, so the
  // logic it clears changes just after an edge and clk must run in reset
  parameter bit SyncAssert = 1'b0
) (
  input  logic clk,
  input  logic rst_n,
  output logic sync_rst_n
);

  // The output flop is kept apart from the chain in front of it, so that lint
  // sees the chain sampled and only the output used as a clear
  logic [Stages-2:0] chain_q;
  logic              out_q;

  if (SyncAssert) begin : g_sync_assert
    // No clear here, the input is sampled like any other asynchronous level.
    // The constraints must cut or bound the path into chain_q[0].
    always_ff @(posedge clk) begin
      chain_q[0] <= rst_n;
      for (int stage = 1; stage < Stages - 1; stage++) chain_q[stage] <= chain_q[stage-1];
      out_q <= chain_q[Stages-2];
    end
  end else begin : g_async_assert
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_q <= '0;
        out_q   <= 1'b0;
      end else begin
        chain_q[0] <= 1'b1;
        for (int stage = 1; stage < Stages - 1; stage++) chain_q[stage] <= chain_q[stage-1];
        out_q <= chain_q[Stages-2];
      end
    end
  end

  assign sync_rst_n = out_q;

`ifndef SYNTHESIS
  if (Stages < 2) begin : g_stages_check
    $error("gx_rst_sync needs at least two stages");
  end

  if (SyncAssert) begin : g_sync_check
    // The output is the input Stages edges late, both ways. Unknown until
    // Stages edges have passed, like any flop without a reset.
    // verilog_format: off
    follows_stages : assert property (@(posedge clk)
      1'b1 ##Stages 1'b1 |-> sync_rst_n === $past(rst_n, Stages));
    // verilog_format: on
  end else begin : g_async_check
    // Checked during reset too, so this one has no disable
    low_in_reset :
    assert property (@(posedge clk) !rst_n |-> !sync_rst_n);

    // verilog_format: off
    release_after_stages : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(rst_n) |-> !sync_rst_n [* Stages] ##1 sync_rst_n);
    // verilog_format: on
  end
`endif

endmodule

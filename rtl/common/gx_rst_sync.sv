// Reset synchronizer with asynchronous assertion and synchronous release
module gx_rst_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk,
  input  logic rst_n,
  output logic sync_rst_n
);

  gx_sync #(
    .Stages    (Stages),
    .Width     (1),
    .ResetValue(1'b0)
  ) u_sync (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (1'b1),
    .q    (sync_rst_n)
  );

`ifndef SYNTHESIS
  // Checked during reset too, so this one has no disable
  low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !sync_rst_n);

  // verilog_format: off
  release_after_stages : assert property (@(posedge clk) disable iff (!rst_n)
    $rose(rst_n) |-> !sync_rst_n [* Stages] ##1 sync_rst_n);
  // verilog_format: on
`endif

endmodule

// Hold of a presented transfer through the reset of its source
//
// On a mesh-clock port a channel passes without a register. If the source
// side goes into reset while its transfer is presented and not yet taken, we
// keep presenting a copy until the handshake, and stale tells the owner to
// keep treating the source as in reset until then. The source is handed the
// ready only for its own transfer, never for a held copy it no longer presents.
module gx_conv_hold #(
  parameter int unsigned Width = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             up_down,
  input  logic             up_valid,
  output logic             up_ready,
  input  logic [Width-1:0] up_data,
  output logic             valid,
  input  logic             ready,
  output logic [Width-1:0] data,
  output logic             stale
);

  logic             shown_q;
  logic             stale_q;
  logic [Width-1:0] hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q <= 1'b0;
      stale_q <= 1'b0;
    end else begin
      shown_q <= valid && !ready;
      stale_q <= valid && !ready && (stale_q || up_down);
    end
  end

  always_ff @(posedge clk) begin
    if (valid && !ready) hold_q <= data;
  end

  assign valid    = shown_q || (up_valid && !up_down);
  assign data     = shown_q ? hold_q : up_data;
  assign up_ready = ready && !stale_q && !up_down;
  assign stale    = stale_q;

`ifndef SYNTHESIS
  // verilog_format: off
  held_until_taken : assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready |=> valid && $stable(data));

  source_agrees : assert property (@(posedge clk) disable iff (!rst_n)
      shown_q && !stale_q && !up_down |-> up_valid && up_data == hold_q);
  // verilog_format: on
`endif

endmodule

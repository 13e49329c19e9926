// Port reset seen between clock edges
//
// up_q is cleared by the raw port reset and gates the port's READYs, so a
// handshake that the reset cuts and the decision to drop it come from one
// node. live samples up_q on the falling edge, so the rising-edge logic that
// uses it sees it settled for half a cycle: an entry taken at a rising edge
// while live was high is dropped at the next rising edge if live has fallen
// in between. live is never cleared by the port reset itself.
module gx_live_sample (
  input  logic clk,
  input  logic rst_n,
  input  logic port_rst_n,
  output logic up,
  output logic live
);

  logic up_q;
  logic live_q;

  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) up_q <= 1'b0;
    else up_q <= 1'b1;
  end

  // A port reset that falls close to the falling edge can leave this flop
  // metastable, with half a cycle to settle before it is used
  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= up_q;
  end

  assign up   = up_q;
  assign live = live_q;

`ifndef SYNTHESIS
  // verilog_format: off
  a_live_follows : assert property (@(negedge clk) disable iff (!rst_n)
      $past(rst_n) |-> live_q == $past(up_q));
  // verilog_format: on
`endif

endmodule

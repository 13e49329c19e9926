// Flop synchronizer for single bits and gray-coded words
module gx_sync #(
  parameter int unsigned Stages = 2,
  parameter int unsigned Width = 1,
  parameter logic [Width-1:0] ResetValue = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [Width-1:0] d,
  output logic [Width-1:0] q
);

  // The first stage samples an asynchronous input. The constraints must cut or
  // bound the path into stage_q[0], and the stages must be placed close together.
  logic [Stages-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q <= {stage_q[Stages-2:0], d};
    end
  end

  assign q = stage_q[Stages-1];

`ifndef SYNTHESIS
  if (Stages < 2) begin : g_stages_check
    $error("gx_sync needs at least two stages");
  end

  // The extra cycle covers a reset released by a flop on this clock, where the
  // check would start on the edge that still clears the stages. We compare
  // with === because a synchronizer without reset starts unknown in a
  // four-state run and passes an unknown input on, which is not a fault.
  // verilog_format: off
  q_follows_d : assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##(Stages + 1) 1'b1 |-> q === $past(d, Stages));
  // verilog_format: on
`endif

endmodule

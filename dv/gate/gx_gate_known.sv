// Fails when a netlist output is unknown while valid, from the third cycle after reset
module gx_gate_known #(
    parameter int unsigned Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic [Width-1:0] value
);

  logic [1:0] cycles_out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= '0;
    end else if (cycles_out_of_reset != 2'd3) begin
      cycles_out_of_reset <= cycles_out_of_reset + 2'd1;
    end
  end

  known_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cycles_out_of_reset == 2'd3 && valid |-> !$isunknown(
      value
  ))
  else $error("gate: unknown output bits %b in %m", value);

endmodule

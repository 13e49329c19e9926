// AXI timing at one port: every signal changes only just after a rising edge of the port clock
module gx_tb_edge_check
  import gx_axi_pkg::*;
#(
  parameter string Port = "initiator",
  parameter int Node = 0
) (
  input logic           clk,
  input logic           rst_n,
  input gx_axi_req512_t req,
  input gx_axi_rsp512_t rsp
);

  logic        armed;
  int unsigned changes;

  // Reset is asynchronous, so the check starts at the first rising edge out of
  // reset and pauses while reset is asserted
  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    armed <= rst_n;
  end

  // A change seen while the clock is low came from some other edge
  always @(req or rsp) begin
    if (armed && rst_n) begin
      changes++;
      if (!clk) begin
        $fatal(1, "%s %0d: port signals changed with the port clock low", Port, Node);
      end
    end
  end

  final begin
    if (changes == 0) $fatal(1, "%s %0d: no port signal changed out of reset", Port, Node);
  end

endmodule

bind gx_tb_axi_check gx_tb_edge_check #(
  .Port(Port),
  .Node(Node)
) u_edge (
  .clk  (clk),
  .rst_n(rst_n),
  .req  (req),
  .rsp  (rsp)
);

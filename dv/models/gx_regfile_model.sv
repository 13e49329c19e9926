// Behavioural 1R1W register file shared by the fakeregfile macro models
module gx_regfile_model #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 46,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 rclk,
  input  logic                 ren_in,
  input  logic [AddrWidth-1:0] raddr_in,
  output logic [    Width-1:0] rdata_out,
  input  logic                 wclk,
  input  logic                 wen_in,
  input  logic [AddrWidth-1:0] waddr_in,
  input  logic [    Width-1:0] wdata_in,
  input  logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Depth];

  // A set wmask_in bit writes that bit. An unknown enable or address spoils the
  // whole array, so that a netlist started from X shows it.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned word = 0; word < Depth; word++) begin
        mem[word] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Registered read, output held while ren_in is low
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

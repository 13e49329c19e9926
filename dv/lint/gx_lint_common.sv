// Lint and elaboration top of the RAM wrapper at the shipped sizes and the synchronizers
module gx_lint_common #(
  localparam int unsigned NumRams   = 5,
  localparam int unsigned AddrWidth = 7,
  localparam int unsigned DataWidth = 288
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [  NumRams-1:0]                wr_en,
  input  logic [AddrWidth-1:0]                wr_addr,
  input  logic [DataWidth-1:0]                wr_data,
  input  logic [  NumRams-1:0]                rd_en,
  input  logic [AddrWidth-1:0]                rd_addr,
  output logic [  NumRams-1:0][DataWidth-1:0] rd_data,
  input  logic [          3:0]                async_d,
  output logic [          3:0]                async_q,
  output logic                                sync_rst_n
);

  localparam int unsigned Depths[NumRams] = '{128, 32, 32, 51, 32};
  localparam int unsigned Widths[NumRams] = '{256, 128, 288, 288, 144};

  for (genvar ram = 0; ram < NumRams; ram++) begin : g_ram
    localparam int unsigned Depth = Depths[ram];
    localparam int unsigned Width = Widths[ram];
    localparam int unsigned RamAddrWidth = $clog2(Depth);

    gx_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
    ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en[ram]),
      .wr_addr(wr_addr[RamAddrWidth-1:0]),
      .wr_data(wr_data[Width-1:0]),
      .rd_en  (rd_en[ram]),
      .rd_addr(rd_addr[RamAddrWidth-1:0]),
      .rd_data(rd_data[ram][Width-1:0])
    );

    if (Width < DataWidth) begin : g_pad
      assign rd_data[ram][DataWidth-1:Width] = '0;
    end
  end

  gx_sync #(
    .Stages(3),
    .Width (4)
  ) u_sync (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (async_d),
    .q    (async_q)
  );

  gx_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .sync_rst_n(sync_rst_n)
  );

endmodule

// Two-port RAM with one write port and one synchronous read port
//
// Read data appears the cycle after rd_en and holds until the next read. Arrays
// of up to FlopMaxBits stay in flops. Larger ones are tiled from the 1R1W
// register file macro that needs the least area, side by side in width and
// stacked in depth, with the row select registered for the output mux.
module gx_ram_1r1w #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk,
  input  logic                 rst_n,
  // write port
  input  logic                 wr_en,
  input  logic [AddrWidth-1:0] wr_addr,
  input  logic [    Width-1:0] wr_data,
  // read port
  input  logic                 rd_en,
  input  logic [AddrWidth-1:0] rd_addr,
  output logic [    Width-1:0] rd_data
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = Depth * Width <= FlopMaxBits;

  // Macro kinds and their areas in 0.001 um2
  localparam int unsigned KindRf128x64 = 0;
  localparam int unsigned KindRf64x64 = 1;
  localparam int unsigned KindRf32x46 = 2;

  function automatic int unsigned tiled_area(int unsigned macro_depth, int unsigned macro_width,
                                             int unsigned macro_area);
    return ((Depth + macro_depth - 1) / macro_depth) * ((Width + macro_width - 1) / macro_width) *
        macro_area;
  endfunction

  localparam int unsigned AreaRf128x64 = tiled_area(128, 64, 275188);
  localparam int unsigned AreaRf64x64 = tiled_area(64, 64, 229324);
  localparam int unsigned AreaRf32x46 = tiled_area(32, 46, 82413);

  localparam int unsigned MacroKind =
      (AreaRf128x64 <= AreaRf64x64 && AreaRf128x64 <= AreaRf32x46) ? KindRf128x64 :
      (AreaRf64x64 <= AreaRf32x46) ? KindRf64x64 : KindRf32x46;
  localparam int unsigned MacroDepth =
      (MacroKind == KindRf128x64) ? 128 : (MacroKind == KindRf64x64) ? 64 : 32;
  localparam int unsigned MacroWidth = (MacroKind == KindRf32x46) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);

  // Tiling
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned TiledAddrWidth = MacroAddrWidth + RowWidth;
  localparam int unsigned TiledWidth = Cols * MacroWidth;

  // A read of the word written in the same cycle returns the old word, as the
  // macro does with both of its clocks on clk. The flop array does the same.
  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end

  end else begin : g_macros
    logic [TiledAddrWidth-1:0]                 wr_addr_tiled;
    logic [TiledAddrWidth-1:0]                 rd_addr_tiled;
    logic [    TiledWidth-1:0]                 wr_data_tiled;
    logic [          Rows-1:0]                 row_wr_en;
    logic [          Rows-1:0]                 row_rd_en;
    logic [          Rows-1:0][TiledWidth-1:0] row_rd_data;
    logic [    TiledWidth-1:0]                 rd_data_tiled;

    // Zero-extended to the tiled size
    always_comb begin
      wr_addr_tiled = '0;
      rd_addr_tiled = '0;
      wr_data_tiled = '0;
      wr_addr_tiled[AddrWidth-1:0] = wr_addr;
      rd_addr_tiled[AddrWidth-1:0] = rd_addr;
      wr_data_tiled[Width-1:0] = wr_data;
    end

    // Row select
    if (Rows > 1) begin : g_rows
      logic [RowWidth-1:0] wr_row;
      logic [RowWidth-1:0] rd_row;
      logic [RowWidth-1:0] rd_row_q;

      assign wr_row = wr_addr_tiled[TiledAddrWidth-1-:RowWidth];
      assign rd_row = rd_addr_tiled[TiledAddrWidth-1-:RowWidth];

      always_comb begin
        row_wr_en = '0;
        row_rd_en = '0;
        row_wr_en[wr_row] = wr_en;
        row_rd_en[rd_row] = rd_en;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_row_q <= '0;
        end else if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data_tiled = row_rd_data[rd_row_q];
    end else begin : g_one_row
      assign row_wr_en = wr_en;
      assign row_rd_en = rd_en;
      assign rd_data_tiled = row_rd_data[0];
    end

    // Macro array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroWidth-1:0] tile_wr_data;
        logic [MacroWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_tiled[col*MacroWidth+:MacroWidth];
        assign row_rd_data[row][col*MacroWidth+:MacroWidth] = tile_rd_data;

        if (MacroKind == KindRf128x64) begin : g_rf128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en[row]),
            .raddr_in (rd_addr_tiled[MacroAddrWidth-1:0]),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en[row]),
            .waddr_in (wr_addr_tiled[MacroAddrWidth-1:0]),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end else if (MacroKind == KindRf64x64) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en[row]),
            .raddr_in (rd_addr_tiled[MacroAddrWidth-1:0]),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en[row]),
            .waddr_in (wr_addr_tiled[MacroAddrWidth-1:0]),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end else begin : g_rf32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en[row]),
            .raddr_in (rd_addr_tiled[MacroAddrWidth-1:0]),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en[row]),
            .waddr_in (wr_addr_tiled[MacroAddrWidth-1:0]),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end
      end
    end

    assign rd_data = rd_data_tiled[Width-1:0];

    // Unread padding
    if (TiledWidth > Width) begin : g_pad_cols
      logic unused_pad_cols;
      assign unused_pad_cols = ^rd_data_tiled[TiledWidth-1:Width];
    end

    if (Rows == 1) begin : g_pad_row
      logic unused_pad_row;
      assign unused_pad_row = ^{wr_addr_tiled[TiledAddrWidth-1], rd_addr_tiled[TiledAddrWidth-1]};
    end
  end

`ifndef SYNTHESIS
  enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}));

  wr_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(wr_addr) < Depth);

  rd_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < Depth);
`endif

endmodule

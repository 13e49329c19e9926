// Random traffic on one RAM wrapper against a behavioural array
module gx_ram_check #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 32,
  parameter int unsigned Cycles = 20000,
  parameter bit ExpectFlops = 1'b1,
  parameter int unsigned ExpectMacroDepth = 0,
  parameter int unsigned ExpectMacroWidth = 0,
  parameter int unsigned ExpectRows = 0,
  parameter int unsigned ExpectCols = 0,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic        clk,
  input  logic        rst_n,
  output logic        done,
  output int unsigned reads_checked,
  output int unsigned holds_checked,
  output int unsigned collisions_checked
);

  localparam int unsigned WideWidth = (Width + 31) / 32 * 32;

  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    Width-1:0] wr_data;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    Width-1:0] rd_data;

  gx_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  // Tiling chosen by the wrapper
  initial begin
    #0;
    if (u_ram.UseFlops !== ExpectFlops) begin
      $fatal(1, "%0dx%0d: flops %0d, expected %0d", Depth, Width, u_ram.UseFlops, ExpectFlops);
    end
    if (!ExpectFlops && (u_ram.MacroDepth != ExpectMacroDepth ||
                         u_ram.MacroWidth != ExpectMacroWidth || u_ram.Rows != ExpectRows ||
                         u_ram.Cols != ExpectCols)) begin
      $fatal(1, "%0dx%0d: tiled as %0d x %0d of %0dx%0d, expected %0d x %0d of %0dx%0d", Depth,
             Width, u_ram.Rows, u_ram.Cols, u_ram.MacroDepth, u_ram.MacroWidth, ExpectRows,
             ExpectCols, ExpectMacroDepth, ExpectMacroWidth);
    end
  end

  // Reference
  logic        [    Width-1:0] model_mem      [Depth];
  bit                          model_written  [Depth];
  logic        [    Width-1:0] expected;
  bit                          expected_valid;

  // Stimulus state
  int unsigned                 cycle;
  int unsigned                 fill_addr;
  int unsigned                 wr_percent;
  int unsigned                 rd_percent;
  logic                        next_wr_en;
  logic        [AddrWidth-1:0] next_wr_addr;

  function automatic logic [Width-1:0] random_word();
    logic [WideWidth-1:0] wide;
    for (int unsigned word = 0; word < WideWidth / 32; word++) begin
      wide[word*32+:32] = $urandom();
    end
    return wide[Width-1:0];
  endfunction

  // Tile edges and the ends of the array are drawn often
  function automatic logic [AddrWidth-1:0] random_addr();
    int unsigned corners[8] = '{0, 31, 32, 63, 64, 127, 128, Depth - 1};
    int unsigned pick;
    pick = corners[$urandom_range(7)];
    if ($urandom_range(99) < 25 && pick < Depth) begin
      return AddrWidth'(pick);
    end
    return AddrWidth'($urandom_range(Depth - 1));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
      wr_addr <= '0;
      rd_addr <= '0;
      wr_data <= '0;
      done <= 1'b0;
      cycle = 0;
      fill_addr = 0;
      wr_percent = 50;
      rd_percent = 50;
      expected_valid = 1'b0;
      reads_checked = 0;
      holds_checked = 0;
      collisions_checked = 0;
      for (int unsigned word = 0; word < Depth; word++) begin
        model_written[word] = 1'b0;
      end
    end else begin
      // Read data from the last read, held since then
      if (expected_valid) begin
        if (rd_data !== expected) begin
          $fatal(1, "%0dx%0d cycle %0d: read %h, expected %h", Depth, Width, cycle, rd_data,
                 expected);
        end
      end

      // Reference update, read before write
      if (rd_en) begin
        expected_valid = model_written[rd_addr];
        expected = model_mem[rd_addr];
        if (expected_valid) begin
          reads_checked++;
          if (wr_en && wr_addr == rd_addr) begin
            collisions_checked++;
          end
        end
      end else if (expected_valid) begin
        holds_checked++;
      end
      if (wr_en) begin
        model_mem[wr_addr] = wr_data;
        model_written[wr_addr] = 1'b1;
      end

      // New port rates every 256 cycles
      if (cycle % 256 == 0) begin
        wr_percent = $urandom_range(3) * 30 + 10;
        rd_percent = $urandom_range(3) * 30 + 10;
      end

      // Next stimulus, filling every word first
      if (fill_addr < Depth) begin
        next_wr_en   = 1'b1;
        next_wr_addr = AddrWidth'(fill_addr);
        fill_addr++;
      end else begin
        next_wr_en   = $urandom_range(99) < wr_percent;
        next_wr_addr = random_addr();
      end
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
      rd_en   <= $urandom_range(99) < rd_percent;
      rd_addr <= ($urandom_range(99) < 15) ? next_wr_addr : random_addr();

      cycle++;
      if (cycle >= Cycles) begin
        done <= 1'b1;
      end
    end
  end

endmodule

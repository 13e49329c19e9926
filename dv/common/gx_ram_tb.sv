// RAM wrapper at the shipped sizes, two flop arrays and one stacked tiling
module gx_ram_tb;

  localparam int unsigned NumChecks = 7;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;

  // Sizes and the tiling each must get, a macro depth of 0 meaning flops
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned rows;
    int unsigned cols;
  } size_t;

  localparam size_t Sizes[NumChecks] = '{
    '{12, 20, 0, 0, 0, 0},
    '{32, 128, 0, 0, 0, 0},
    '{128, 256, 128, 64, 1, 4},
    '{32, 144, 32, 46, 1, 4},
    '{32, 288, 32, 46, 1, 7},
    '{51, 288, 64, 64, 1, 5},
    '{200, 72, 128, 64, 2, 2}
  };

  logic                        clk;
  logic                        rst_n;
  logic        [NumChecks-1:0] done;
  int unsigned                 reads_checked     [NumChecks];
  int unsigned                 holds_checked     [NumChecks];
  int unsigned                 collisions_checked[NumChecks];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar check = 0; check < NumChecks; check++) begin : g_check
    gx_ram_check #(
      .Depth           (Sizes[check].depth),
      .Width           (Sizes[check].width),
      .Cycles          (Cycles),
      .ExpectFlops     (Sizes[check].macro_depth == 0),
      .ExpectMacroDepth(Sizes[check].macro_depth),
      .ExpectMacroWidth(Sizes[check].macro_width),
      .ExpectRows      (Sizes[check].rows),
      .ExpectCols      (Sizes[check].cols)
    ) u_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .done              (done[check]),
      .reads_checked     (reads_checked[check]),
      .holds_checked     (holds_checked[check]),
      .collisions_checked(collisions_checked[check])
    );
  end

  // Reset, run and count what was checked
  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    @(posedge clk);
    for (int unsigned check = 0; check < NumChecks; check++) begin
      $display("%0dx%0d: %0d reads, %0d held reads, %0d read-during-write", Sizes[check].depth,
               Sizes[check].width, reads_checked[check], holds_checked[check],
               collisions_checked[check]);
      if (reads_checked[check] < Cycles / 10 || holds_checked[check] < Cycles / 20 ||
          collisions_checked[check] < 100) begin
        $fatal(1, "%0dx%0d exercised too little", Sizes[check].depth, Sizes[check].width);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", WatchdogCycles);
  end

endmodule

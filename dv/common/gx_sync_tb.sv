// Synchronizers against delay lines, and the reset synchronizer under random reset pulses
module gx_sync_tb;

  localparam int unsigned Pulses = 200;
  localparam int unsigned WatchdogCycles = Pulses * 80 + 1000;
  localparam logic [7:0] WideReset = 8'ha5;

  logic       clk;
  logic       rst_n;
  logic       narrow_d;
  logic       narrow_q;
  logic [7:0] wide_d;
  logic [7:0] wide_q;
  logic       sync_rst_2_n;
  logic       sync_rst_4_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gx_sync #(
    .Stages(2),
    .Width (1)
  ) u_sync_narrow (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (narrow_d),
    .q    (narrow_q)
  );

  gx_sync #(
    .Stages    (3),
    .Width     (8),
    .ResetValue(WideReset)
  ) u_sync_wide (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (wide_d),
    .q    (wide_q)
  );

  gx_rst_sync #(
    .Stages(2)
  ) u_rst_sync_2 (
    .clk       (clk),
    .rst_n     (rst_n),
    .sync_rst_n(sync_rst_2_n)
  );

  gx_rst_sync #(
    .Stages(4)
  ) u_rst_sync_4 (
    .clk       (clk),
    .rst_n     (rst_n),
    .sync_rst_n(sync_rst_4_n)
  );

  // Delay lines, each entry one clock of sampled input
  logic              narrow_line    [2];
  logic        [7:0] wide_line      [3];
  int unsigned       narrow_checked;
  int unsigned       wide_checked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      narrow_line = '{default: 1'b0};
      wide_line   = '{default: WideReset};
    end else begin
      if (narrow_q !== narrow_line[1]) begin
        $fatal(1, "narrow sync gave %b, expected %b", narrow_q, narrow_line[1]);
      end
      if (wide_q !== wide_line[2]) begin
        $fatal(1, "wide sync gave %h, expected %h", wide_q, wide_line[2]);
      end
      narrow_checked++;
      wide_checked++;
      // Shifted one element at a time, because Verilator assigns a pattern that
      // reads its own target element by element and would copy the new value on.
      narrow_line[1] = narrow_line[0];
      narrow_line[0] = narrow_d;
      wide_line[2] = wide_line[1];
      wide_line[1] = wide_line[0];
      wide_line[0] = wide_d;
    end
  end

  always @(posedge clk) begin
    narrow_d <= 1'($urandom());
    wide_d   <= 8'($urandom());
  end

  // Rising edges from reset release to sync_rst_n
  task automatic count_release(input int unsigned stages, const ref logic sync_rst_n);
    int unsigned edges;
    edges = 0;
    while (sync_rst_n !== 1'b1) begin
      @(posedge clk);
      edges++;
      #1;
      if (edges > stages) begin
        break;
      end
    end
    if (edges != stages) begin
      $fatal(1, "reset sync with %0d stages released after %0d edges", stages, edges);
    end
  endtask

  // Keeps reset edges clear of the rising clock edges, 10 ns apart
  function automatic realtime off_edge_delay();
    return $urandom_range(9600, 200) * 1ps;
  endfunction

  // Reset pulses at random offsets from the clock, some shorter than a cycle
  initial begin
    narrow_checked = 0;
    wide_checked = 0;
    // Power-on reset falls just after time zero. The flops take reset on the
    // falling edge of rst_n, so a reset that starts low from time zero would
    // reach them only at the first clock edge, one sample after low_in_reset
    // looks, where the silicon's level-sensitive reset is already in effect.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    #1;
    for (int unsigned pulse = 0; pulse < Pulses; pulse++) begin
      @(posedge clk);
      #(off_edge_delay());
      rst_n = 1'b0;
      #0.1;
      if (sync_rst_2_n !== 1'b0 || sync_rst_4_n !== 1'b0) begin
        $fatal(1, "reset sync did not assert at once");
      end
      if (narrow_q !== 1'b0 || wide_q !== WideReset) begin
        $fatal(1, "sync did not take its reset value at once");
      end
      if (pulse % 4 != 0) begin
        repeat ($urandom_range(4)) @(posedge clk);
      end
`ifdef VERILATOR
      // Every pulse covers a rising edge under Verilator, which looks at
      // disable iff on clock edges only. A pulse between two edges would leave
      // the checks of q_follows_d running through the reset.
      @(posedge clk);
`endif
      #(off_edge_delay());
      rst_n = 1'b1;
      fork
        count_release(2, sync_rst_2_n);
        count_release(4, sync_rst_4_n);
      join
      repeat ($urandom_range(40, 4)) @(posedge clk);
    end
    if (narrow_checked < Pulses * 10 || wide_checked < Pulses * 10) begin
      $fatal(1, "only %0d and %0d sync samples checked", narrow_checked, wide_checked);
    end
    $display("%0d reset pulses, %0d sync samples checked", Pulses, narrow_checked);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", WatchdogCycles);
  end

endmodule

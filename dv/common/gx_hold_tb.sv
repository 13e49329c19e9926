// Hold of a presented transfer through its source's reset, against random
// source resets and backpressure
module gx_hold_tb;

  localparam int unsigned Width = 8;
  localparam int unsigned Cycles = 20000;

  logic             clk;
  logic             rst_n;
  logic             up_down;
  logic             up_valid;
  logic             up_ready;
  logic [Width-1:0] up_data;
  logic             valid;
  logic             ready;
  logic [Width-1:0] data;
  logic             stale;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gx_conv_hold #(
      .Width(Width)
  ) u_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .up_down (up_down),
      .up_valid(up_valid),
      .up_ready(up_ready),
      .up_data (up_data),
      .valid   (valid),
      .ready   (ready),
      .data    (data),
      .stale   (stale)
  );

  // What the previous cycle left presented and not taken
  logic                    held;
  logic        [Width-1:0] held_data;
  int unsigned             checked;
  int unsigned             copies;
  int unsigned             ignored;

  // Checked just before each rising edge, once the inputs have settled
  task automatic check(int cycle);
    if (valid && !held && !(up_valid && !up_down)) begin
      $fatal(1, "cycle %0d: a transfer is presented while the source is down (down %b valid %b)",
             cycle, up_down, up_valid);
    end
    if (held && (!valid || data !== held_data)) begin
      $fatal(1, "cycle %0d: a presented transfer was withdrawn or changed (%h to %h)", cycle,
             held_data, data);
    end
    if (!held && valid && data !== up_data) begin
      $fatal(1, "cycle %0d: data %h, the source presents %h", cycle, data, up_data);
    end
    if (up_ready && (up_down || !ready)) begin
      $fatal(1, "cycle %0d: ready handed to the source while down %b or ready %b", cycle, up_down,
             ready);
    end
    if (up_valid && up_ready && !(valid && ready && data === up_data)) begin
      $fatal(1, "cycle %0d: the source was told its transfer %h was taken, but it was not", cycle,
             up_data);
    end
    if (valid && ready && !held && up_valid && !up_down && !up_ready && !stale) begin
      $fatal(1, "cycle %0d: transfer %h taken without ready to its source", cycle, up_data);
    end
    if (held && up_down) copies++;
    if (up_valid && up_down && !held) ignored++;
    checked++;
  endtask

  // The source keeps a transfer until it is taken, unless it goes down. While
  // down it may still drive VALID, which the hold must ignore.
  initial begin
    rst_n = 1'b0;
    up_down = 1'b0;
    up_valid = 1'b0;
    up_data = '0;
    ready = 1'b0;
    held = 1'b0;
    held_data = '0;
    checked = 0;
    copies = 0;
    ignored = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if (!up_valid || up_ready || up_down) begin
        up_valid = $urandom_range(2) != 0;
        up_data  = Width'($urandom());
      end
      if ($urandom_range(15) == 0) up_down = !up_down;
      ready = $urandom_range(2) == 0;
      #8;
      check(cycle);
      @(posedge clk);
      held = valid && !ready;
      if (held) held_data = data;
      #1;
    end
    if (copies < 100 || ignored < 100) begin
      $fatal(1, "only %0d held copies and %0d ignored transfers while down", copies, ignored);
    end
    $display("%0d cycles checked, %0d held copies and %0d ignored transfers while down", checked,
             copies, ignored);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (Cycles * 2 + 100) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", Cycles * 2 + 100);
  end

endmodule

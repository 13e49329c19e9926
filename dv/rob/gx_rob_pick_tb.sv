// Round-robin tag pick of the reorder buffer against a model of its rule
module gx_rob_pick_tb;

  localparam int unsigned Width = 16;
  localparam int unsigned IndexWidth = $clog2(Width);
  localparam int unsigned Cycles = 20000;

  logic                  clk;
  logic                  rst_n;
  logic [     Width-1:0] req;
  logic [     Width-1:0] prio;
  logic                  advance;
  logic                  grant_valid;
  logic [IndexWidth-1:0] grant_index;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gx_rob_pick #(
      .Width(Width)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .prio       (prio),
      .advance    (advance),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // Critical requests first, then the first eligible tag after the last one
  // taken, wrapping. Only a taken grant moves the pointer.
  int unsigned last;
  int unsigned checked;
  int unsigned taken;
  int unsigned held;

  function automatic int expected_grant(logic [Width-1:0] request, logic [Width-1:0] critical);
    logic [Width-1:0] eligible;
    eligible = ((request & critical) != '0) ? (request & critical) : request;
    for (int step = 1; step <= Width; step++) begin
      int index;
      index = (last + step) % Width;
      if (eligible[index]) return index;
    end
    return -1;
  endfunction

  // Sparse and dense request vectors, and stalls of several cycles
  task automatic drive();
    int unsigned density;
    density = $urandom_range(3);
    for (int index = 0; index < Width; index++) begin
      req[index]  = ($urandom_range(3) < density) || ($urandom_range(15) == 0);
      prio[index] = $urandom_range(7) == 0;
    end
    advance = $urandom_range(2) == 0;
  endtask

  initial begin
    int want;
    rst_n = 1'b0;
    req = '0;
    prio = '0;
    advance = 1'b0;
    last = Width - 1;
    checked = 0;
    taken = 0;
    held = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      drive();
      #1;
      want = expected_grant(req, prio);
      if (grant_valid !== (want >= 0)) begin
        $fatal(1, "cycle %0d: grant_valid %b, expected %b (req %h prio %h last %0d)", cycle,
               grant_valid, want >= 0, req, prio, last);
      end
      if (want >= 0 && int'(grant_index) != want) begin
        $fatal(1, "cycle %0d: grant %0d, expected %0d (req %h prio %h last %0d)", cycle,
               grant_index, want, req, prio, last);
      end
      checked++;
      @(posedge clk);
      if (advance && want >= 0) begin
        last = want;
        taken++;
      end else if (want >= 0) begin
        held++;
      end
      #1;
    end
    if (taken < Cycles / 8 || held < Cycles / 8) begin
      $fatal(1, "only %0d grants taken and %0d held", taken, held);
    end
    $display("%0d cycles checked, %0d grants taken, %0d held", checked, taken, held);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (Cycles * 3 + 100) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", Cycles * 3 + 100);
  end

endmodule

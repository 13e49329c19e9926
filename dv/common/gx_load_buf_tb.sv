// Load buffer behind a live sample, with port resets falling in either half of the cycle after a load
// and just before a load edge
module gx_load_buf_tb;

  localparam int unsigned Rounds = 300;
  localparam int unsigned Width = 16;
  localparam realtime Period = 10ns;
  localparam int unsigned WatchdogCycles = Rounds * 60 + 1000;

  logic             clk;
  logic             rst_n;
  logic             port_rst_n;
  logic             up;
  logic             live;
  logic             offer;
  logic             take;
  logic             torn;
  logic [Width-1:0] store_data;
  logic             load;
  logic             pop;
  logic             valid;
  logic [Width-1:0] head;
  logic [      1:0] count;
  logic [      1:0] held_count;

  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  gx_live_sample u_live (
    .clk       (clk),
    .rst_n     (rst_n),
    .port_rst_n(port_rst_n),
    .up        (up),
    .live      (live)
  );

  gx_load_buf #(
    .Depth(2),
    .Width(Width)
  ) u_buf (
    .clk       (clk),
    .rst_n     (rst_n),
    .live      (live),
    .store_data(store_data),
    .load      (load),
    .pop       (pop),
    .valid     (valid),
    .head      (head),
    .count     (count),
    .held_count(held_count)
  );

  // READY as a port would give it, from the full count and gated by up. A
  // handshake that a port reset cuts at an edge may still reach the valid
  // bit, which torn stands for.
  assign load = (offer && up && count != 2'd2) || torn;
  assign pop  = valid && take;

  // Expected entries, and the last load with its edge time
  logic    [Width-1:0] expected    [$];
  logic                loaded_last;
  realtime             loaded_at;
  int unsigned         pops;
  int unsigned         dropped;
  int unsigned         kept;
  int unsigned         torn_set;
  int unsigned         torn_clear;
  int unsigned         cut_full;

  always @(posedge clk) begin
    loaded_last <= 1'b0;
    if (rst_n) begin
      if (held_count != 2'(expected.size())) begin
        $fatal(1, "%t: %0d entries held, %0d expected", $realtime, held_count, expected.size());
      end
      if (count < held_count || count > held_count + 2'd1) begin
        $fatal(1, "%t: count %0d against %0d held", $realtime, count, held_count);
      end
      if (valid !== (expected.size() != 0)) begin
        $fatal(1, "%t: valid %b with %0d expected", $realtime, valid, expected.size());
      end
      if (pop) begin
        if (head !== expected[0]) begin
          $fatal(1, "%t: popped %h, expected %h", $realtime, head, expected[0]);
        end
        void'(expected.pop_front());
        pops++;
      end
      if (load && !torn) begin
        expected.push_back(store_data);
        loaded_last <= 1'b1;
        loaded_at   <= $realtime;
      end
    end
  end

  // Offers and pops change just after each rising edge
  always @(posedge clk) begin
    offer      <= $urandom_range(3) != 0;
    take       <= $urandom_range(1) != 0;
    store_data <= Width'($urandom());
  end

  // Fall of the port reset at a random time after a load edge: before the
  // falling edge the load is dropped, after it the load is kept
  task automatic cut_after_load();
    realtime offset;
    bit      early;
    do begin
      @(posedge clk);
      #1ps;
    end while (!loaded_last);
    early = $urandom_range(1) != 0;
    if (early) offset = $urandom_range(4500, 200) * 1ps;
    else offset = $urandom_range(9800, 5500) * 1ps;
    #(offset - 1ps);
    port_rst_n = 1'b0;
    if (early) begin
      void'(expected.pop_back());
      dropped++;
    end else begin
      kept++;
    end
    repeat ($urandom_range(4, 2)) @(posedge clk);
    #($urandom_range(9000, 1000) * 1ps);
    port_rst_n = 1'b1;
  endtask

  // Fall of the port reset just before a rising edge with a request
  // offered. A load at that edge must be dropped whether it set its valid
  // bit or not, and the entries before it kept, also with the buffer full.
  task automatic cut_at_edge();
    do begin
      @(posedge clk);
      #(Period - 1ps);
    end while (!offer);
    port_rst_n = 1'b0;
    torn = count != 2'd2 && $urandom_range(1) != 0;
    if (torn) torn_set++;
    else if (count != 2'd2) torn_clear++;
    else cut_full++;
    @(posedge clk);
    #1ps;
    torn = 1'b0;
    repeat ($urandom_range(4, 2)) @(posedge clk);
    #($urandom_range(9000, 1000) * 1ps);
    port_rst_n = 1'b1;
  endtask

  initial begin
    pops = 0;
    dropped = 0;
    kept = 0;
    torn_set = 0;
    torn_clear = 0;
    cut_full = 0;
    torn = 1'b0;
    rst_n = 1'b1;
    port_rst_n = 1'b1;
    #1ps;
    rst_n = 1'b0;
    port_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2ns;
    rst_n = 1'b1;
    #3ns;
    port_rst_n = 1'b1;
    for (int unsigned round = 0; round < Rounds; round++) begin
      repeat ($urandom_range(12)) @(posedge clk);
      if (round % 3 == 2) cut_at_edge();
      else cut_after_load();
    end
    repeat (10) @(posedge clk);
    if (dropped < Rounds / 6 || kept < Rounds / 6 || torn_set < Rounds / 12 ||
        torn_clear < Rounds / 12 || cut_full < Rounds / 60 || pops < Rounds) begin
      $fatal(1, "only %0d drops, %0d keeps, %0d cut loads set, %0d clear, %0d cuts when full and %0d pops",
             dropped, kept, torn_set, torn_clear, cut_full, pops);
    end
    $display("%0d port resets: %0d loads dropped, %0d kept, %0d cut at the edge (%0d set, %0d full), %0d pops",
             Rounds, dropped, kept, torn_set + torn_clear + cut_full, torn_set, cut_full, pops);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", WatchdogCycles);
  end

endmodule

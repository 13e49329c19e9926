// Target-side clock crossing through port resets with responses still inside
module gx_cross_tb;

  localparam int unsigned RWidth = 12;
  localparam int unsigned BWidth = 6;
  localparam int unsigned RspDepth = 8;
  localparam int unsigned Rounds = 60;
  localparam int unsigned WaitCycles = 40;
  localparam int unsigned OpenCycles = 60;

  logic              clk;
  logic              rst_n;
  logic              ep_clk;
  logic              ep_rst_n;
  logic              ep_live;
  logic              ep_open;
  logic              mesh_open;
  logic              port_up;
  logic              rsp_clear;
  logic              in_r_valid;
  logic              in_r_ready;
  logic [RWidth-1:0] in_r;
  logic              in_b_valid;
  logic              in_b_ready;
  logic [BWidth-1:0] in_b;
  logic              out_r_valid;
  logic              out_r_ready;
  logic [RWidth-1:0] out_r;
  logic              out_b_valid;
  logic              out_b_ready;
  logic [BWidth-1:0] out_b;
  logic              unused_requests;
  logic [       3:0] out_w_level;
  logic              out_aw_valid;
  logic              out_w_valid;
  logic              out_ar_valid;
  logic              in_aw_ready;
  logic              in_w_ready;
  logic              in_ar_ready;
  logic [       7:0] out_aw;
  logic [       7:0] out_w;
  logic [       7:0] out_ar;

  // Port clock half period in ns (+ep_half), 3.7 unless given. With +late_cut
  // every port reset falls in the second half of the port cycle after the last
  // handshake, so those beats are all kept and published close to the reset.
  real ep_half;
  bit  late_cut;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("ep_half=%f", ep_half)) ep_half = 3.7;
    late_cut = $test$plusargs("late_cut");
    ep_clk   = 1'b0;
    #0.37;
    forever #(ep_half) ep_clk = ~ep_clk;
  end

  gx_conv_cross #(
      .ReqToMesh(1'b0),
      .AxWidth  (8),
      .WWidth   (8),
      .RWidth   (RWidth),
      .BWidth   (BWidth),
      .RspDepth (RspDepth),
      .WDepth   (4)
  ) u_cross (
      .ep_clk      (ep_clk),
      .ep_rst_n    (ep_rst_n),
      .clk         (clk),
      .rst_n       (rst_n),
      .ep_live     (ep_live),
      .ep_open     (ep_open),
      .mesh_open   (mesh_open),
      .port_up     (port_up),
      .rsp_clear   (rsp_clear),
      .in_aw_valid (1'b0),
      .in_aw_ready (in_aw_ready),
      .in_aw       ('0),
      .in_w_valid  (1'b0),
      .in_w_ready  (in_w_ready),
      .in_w        ('0),
      .in_ar_valid (1'b0),
      .in_ar_ready (in_ar_ready),
      .in_ar       ('0),
      .out_aw_valid(out_aw_valid),
      .out_aw_ready(1'b0),
      .out_aw      (out_aw),
      .out_w_valid (out_w_valid),
      .out_w_ready (1'b0),
      .out_w       (out_w),
      .out_w_level (out_w_level),
      .out_ar_valid(out_ar_valid),
      .out_ar_ready(1'b0),
      .out_ar      (out_ar),
      .in_r_valid  (in_r_valid),
      .in_r_ready  (in_r_ready),
      .in_r        (in_r),
      .in_b_valid  (in_b_valid),
      .in_b_ready  (in_b_ready),
      .in_b        (in_b),
      .out_r_valid (out_r_valid),
      .out_r_ready (out_r_ready),
      .out_r       (out_r),
      .out_b_valid (out_b_valid),
      .out_b_ready (out_b_ready),
      .out_b       (out_b)
  );

  assign unused_requests = ^{in_aw_ready, in_w_ready, in_ar_ready, out_aw_valid, out_w_valid,
                             out_ar_valid, out_aw, out_w, out_ar, out_w_level, port_up, rsp_clear,
                             ep_live};

  // Responses pushed at the port and taken on the mesh side, in order, with
  // the time of each push
  logic        [RWidth-1:0] r_sent        [$];
  logic        [BWidth-1:0] b_sent        [$];
  realtime                  r_times       [$];
  realtime                  b_times       [$];
  int unsigned              r_taken;
  int unsigned              b_taken;
  int unsigned              closed_checks;
  int unsigned              cut_dropped;
  int unsigned              cut_kept;

  always @(posedge clk) begin
    if (out_r_valid && out_r_ready) begin
      if (r_sent.size() == 0 || out_r !== r_sent[0]) begin
        $fatal(1, "R %h out of the crossing, expected %h", out_r, r_sent.size() ? r_sent[0] : 'x);
      end
      void'(r_sent.pop_front());
      void'(r_times.pop_front());
      r_taken++;
    end
    if (out_b_valid && out_b_ready) begin
      if (b_sent.size() == 0 || out_b !== b_sent[0]) begin
        $fatal(1, "B %h out of the crossing, expected %h", out_b, b_sent.size() ? b_sent[0] : 'x);
      end
      void'(b_sent.pop_front());
      void'(b_times.pop_front());
      b_taken++;
    end
  end

  // VALID stays high from beat to beat. Dropping and raising it by two
  // nonblocking assignments in one time step left it low under Verilator.
  task automatic push_r(int count);
    for (int beat = 0; beat < count; beat++) begin
      in_r_valid <= 1'b1;
      in_r       <= RWidth'($urandom());
      do @(posedge ep_clk); while (!in_r_ready);
      r_sent.push_back(in_r);
      r_times.push_back($realtime);
    end
    in_r_valid <= 1'b0;
  endtask

  task automatic push_b(int count);
    for (int beat = 0; beat < count; beat++) begin
      in_b_valid <= 1'b1;
      in_b       <= BWidth'($urandom());
      do @(posedge ep_clk); while (!in_b_ready);
      b_sent.push_back(in_b);
      b_times.push_back($realtime);
    end
    in_b_valid <= 1'b0;
  endtask

  // A beat pushed less than half a port cycle before the port reset falls is
  // dropped, and one pushed earlier is kept. Only the last beat of a stream can
  // be that close, and one pushed in the port cycle before the reset counts.
  task automatic cut_at_reset();
    realtime fall;
    fall = $realtime;
    while (r_times.size() != 0 && fall - r_times[$] < ep_half) begin
      void'(r_sent.pop_back());
      void'(r_times.pop_back());
      cut_dropped++;
    end
    while (b_times.size() != 0 && fall - b_times[$] < ep_half) begin
      void'(b_sent.pop_back());
      void'(b_times.pop_back());
      cut_dropped++;
    end
    if (r_times.size() != 0 && fall - r_times[$] < 2 * ep_half) cut_kept++;
    if (b_times.size() != 0 && fall - b_times[$] < 2 * ep_half) cut_kept++;
  endtask

  task automatic wait_open();
    int unsigned cycles;
    cycles = 0;
    while (!(mesh_open && ep_open)) begin
      @(posedge clk);
      if (++cycles > OpenCycles) $fatal(1, "the crossing did not open in %0d cycles", OpenCycles);
    end
  endtask

  // Each round leaves R beats, B beats or both in the crossing, resets the port
  // alone and holds the mesh side's READY low for a while after the release.
  // The mesh side must stay closed as long as any of those responses is inside.
  initial begin
    int r_count;
    int b_count;
    int unsigned edges;
    real share;
    rst_n = 1'b0;
    ep_rst_n = 1'b0;
    in_r_valid = 1'b0;
    in_b_valid = 1'b0;
    in_r = '0;
    in_b = '0;
    out_r_ready = 1'b0;
    out_b_ready = 1'b0;
    r_taken = 0;
    b_taken = 0;
    closed_checks = 0;
    cut_dropped = 0;
    cut_kept = 0;
    repeat (4) @(posedge clk);
    #1.3 rst_n = 1'b1;
    #2.1 ep_rst_n = 1'b1;
    wait_open();

    for (int round = 0; round < Rounds; round++) begin
      case (round % 3)
        0: begin
          r_count = $urandom_range(RspDepth, 1);
          b_count = 0;
        end
        1: begin
          r_count = 0;
          b_count = $urandom_range(RspDepth, 1);
        end
        default: begin
          r_count = $urandom_range(RspDepth, 1);
          b_count = $urandom_range(RspDepth, 1);
        end
      endcase
      @(posedge ep_clk);
      fork
        push_r(r_count);
        push_b(b_count);
      join
      // The reset falls a share of a port cycle after an edge, away from the
      // falling edge at half of it
      edges = late_cut ? 0 : $urandom_range(3);
      share = late_cut ? $urandom_range(95, 55) / 100.0 : $urandom_range(45, 5) / 100.0;
      if (!late_cut && $urandom_range(1)) share = share + 0.5;
      repeat (edges) @(posedge ep_clk);
      #(2 * ep_half * share);
      ep_rst_n = 1'b0;
      cut_at_reset();
      repeat ($urandom_range(6, 1)) @(posedge ep_clk);
      #1.1 ep_rst_n = 1'b1;

      // The mesh side sees the port go down a few cycles after the reset
      for (int cycles = 0; mesh_open; cycles++) begin
        if (cycles > 12) $fatal(1, "round %0d: the port reset was not seen", round);
        @(posedge clk);
      end
      // A round whose beats were all dropped may open at once
      repeat (WaitCycles) begin
        @(posedge clk);
        if (r_sent.size() != 0 || b_sent.size() != 0) begin
          if (mesh_open) begin
            $fatal(1, "round %0d: mesh side open with %0d R and %0d B still in the crossing",
                   round, r_sent.size(), b_sent.size());
          end
          closed_checks++;
        end
      end

      @(negedge clk);
      out_r_ready = 1'b1;
      out_b_ready = 1'b1;
      wait_open();
      if (r_sent.size() != 0 || b_sent.size() != 0) begin
        $fatal(1, "round %0d: mesh side opened with %0d R and %0d B left", round, r_sent.size(),
               b_sent.size());
      end
      @(negedge clk);
      out_r_ready = 1'b0;
      out_b_ready = 1'b0;
    end
    $display("%0d rounds, %0d R and %0d B beats through port resets, %0d closed cycles checked",
             Rounds, r_taken, b_taken, closed_checks);
    $display("%0d beats dropped and %0d kept within a port cycle of the reset", cut_dropped,
             cut_kept);
    if (late_cut ? cut_kept == 0 || cut_dropped != 0 : cut_dropped == 0 || cut_kept == 0) begin
      $fatal(1, "the resets did not fall in the windows this run is for");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (Rounds * (WaitCycles + OpenCycles + 60) + 200) @(posedge clk);
    $fatal(1, "watchdog: the rounds did not finish");
  end

endmodule

// Reset of one domain while every AXI channel holds VALID against a low READY
module gx_reset_tb;
  import gx_pkg::*;
  import gx_axi_pkg::*;
  import gx_reset_pkg::*;

  localparam gx_cfg_t Cfg = GxCfgSmall;
  localparam int Nodes = 4;
  localparam int MeshPeriodPs = 2600;
  localparam longint MaxCycles = 40000;

  // Pair 0 joins asynchronous ports, pair 1 mesh-clock ports
  localparam int Pairs = 2;
  localparam int PairInit[Pairs] = '{1, 0};
  localparam int PairTgt[Pairs] = '{0, 1};

  // Addresses inside the window of each pair
  localparam longint Write1 = 'h0000;
  localparam longint Read1 = 'h1000;
  localparam longint Write2 = 'h2000;
  localparam longint Read2 = 'h3000;
  localparam longint Fresh = 'h5000;

  logic             clk;
  logic             rst_n;
  logic [Nodes-1:0] init_osc;
  logic [Nodes-1:0] tgt_osc;
  wire  [Nodes-1:0] init_clk;
  wire  [Nodes-1:0] tgt_clk;
  logic [Nodes-1:0] init_rst_n;
  logic [Nodes-1:0] tgt_rst_n;

  wire gx_axi_req512_t [Nodes-1:0] init_req;
  wire gx_axi_rsp512_t [Nodes-1:0] init_rsp;
  wire gx_axi_req512_t [Nodes-1:0] tgt_req;
  wire gx_axi_rsp512_t [Nodes-1:0] tgt_rsp;

  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  wire  [31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;
  wire         irq;

  reset_kind_e      kind;
  longint           mesh_cycle;
  bit [Pairs-1:0]   started;
  bit [Pairs-1:0]   armed;
  bit [Pairs-1:0]   first_done;
  bit [Pairs-1:0]   finished;
  bit               map_ready;

  function automatic int init_period_ps(int node);
    return Cfg.InitAsync[node] ? 2300 + (node * 137 + 61) % 601 : MeshPeriodPs;
  endfunction

  function automatic int tgt_period_ps(int node);
    return Cfg.TgtAsync[node] ? 2300 + (node * 271 + 379) % 601 : MeshPeriodPs;
  endfunction

  function automatic longint window(int pair);
    return 'h100000 + pair * 'h10000;
  endfunction

  gx_noc #(
    .Cfg      (Cfg),
    .axi_req_t(gx_axi_req512_t),
    .axi_rsp_t(gx_axi_rsp512_t)
  ) dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_clk   (init_clk),
    .init_rst_n (init_rst_n),
    .init_req   (init_req),
    .init_rsp   (init_rsp),
    .tgt_clk    (tgt_clk),
    .tgt_rst_n  (tgt_rst_n),
    .tgt_req    (tgt_req),
    .tgt_rsp    (tgt_rsp),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pprot  (apb_pprot),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq        (irq)
  );

  // Clocks
  initial begin
    clk = 1'b0;
    forever #(MeshPeriodPs / 2000.0) clk = ~clk;
  end

  for (genvar n = 0; n < Nodes; n++) begin : g_node
    initial begin
      init_osc[n] = 1'b0;
      #($urandom_range(999) / 1000.0);
      forever #(init_period_ps(n) / 2000.0) init_osc[n] = ~init_osc[n];
    end

    initial begin
      tgt_osc[n] = 1'b0;
      #($urandom_range(999) / 1000.0);
      forever #(tgt_period_ps(n) / 2000.0) tgt_osc[n] = ~tgt_osc[n];
    end

    assign init_clk[n] = Cfg.InitAsync[n] ? init_osc[n] : clk;
    assign tgt_clk[n] = Cfg.TgtAsync[n] ? tgt_osc[n] : clk;

    gx_tb_axi_check #(
      .Port("initiator"),
      .Node(n)
    ) u_init_check (
      .clk  (init_clk[n]),
      .rst_n(init_rst_n[n]),
      .req  (init_req[n]),
      .rsp  (init_rsp[n])
    );

    gx_tb_axi_check #(
      .Port("target"),
      .Node(n)
    ) u_tgt_check (
      .clk  (tgt_clk[n]),
      .rst_n(tgt_rst_n[n]),
      .req  (tgt_req[n]),
      .rsp  (tgt_rsp[n])
    );
  end

  // Idle ports
  for (genvar n = 2; n < Nodes; n++) begin : g_idle
    assign init_req[n] = '0;
    assign tgt_rsp[n] = '0;
  end

  // Watchdog
  initial mesh_cycle = 0;
  always @(posedge clk) begin
    mesh_cycle++;
    if (mesh_cycle > MaxCycles) begin
      $fatal(1, "cycle watchdog: %0d mesh cycles, armed %b first %b finished %b", MaxCycles, armed,
             first_done, finished);
    end
  end

  // APB master
  task automatic apb_access(bit write, int addr, int data, output int rdata, output bit slverr,
                            output int waits);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = 12'(addr);
    apb_pwdata = data;
    apb_pstrb = 4'hF;
    apb_pprot = 3'd0;
    @(posedge clk);
    #0.1 apb_penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_pready) break;
      waits++;
      if (waits > 200) $fatal(1, "APB access to 0x%03x never completes", addr);
    end
    rdata = apb_prdata;
    slverr = apb_pslverr;
    #0.1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(int addr, int data);
    int rdata;
    bit slverr;
    int waits;
    @(negedge clk);
    apb_access(1, addr, data, rdata, slverr, waits);
    if (slverr) $fatal(1, "APB write 0x%03x: PSLVERR", addr);
  endtask

  task automatic apb_expect(int addr, int expected);
    int rdata;
    bit slverr;
    int waits;
    @(negedge clk);
    apb_access(0, addr, 0, rdata, slverr, waits);
    if (slverr || rdata != expected) begin
      $fatal(1, "APB read 0x%03x: 0x%08x PSLVERR %0b, expected 0x%08x", addr, rdata, slverr, expected);
    end
  endtask

  task automatic program_map();
    for (int pair = 0; pair < Pairs; pair++) begin
      apb_write('h100 + 16 * pair, int'(window(pair) >> 12));
      apb_write('h104 + 16 * pair, int'(window(pair) >> 12) + 'hF);
      apb_write('h108 + 16 * pair, 32'h8000_0000 | PairTgt[pair]);
      apb_expect('h108 + 16 * pair, 32'h8000_0000 | PairTgt[pair]);
    end
  endtask

  // One initiator and its target, driven and checked on their own clocks
  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    localparam int I = PairInit[p];
    localparam int T = PairTgt[p];
    localparam int ManagerBytes = 8 << Cfg.InitWidth[I];
    localparam int SubBytes = 8 << Cfg.TgtWidth[T];
    localparam longint Base = 'h100000 + p * 'h10000;

    gx_reset_manager #(
      .Node     (I),
      .PortBytes(ManagerBytes)
    ) u_manager (
      .clk  (init_clk[I]),
      .rst_n(init_rst_n[I]),
      .req  (init_req[I]),
      .rsp  (init_rsp[I])
    );

    gx_reset_subordinate #(
      .Node     (T),
      .PortBytes(SubBytes)
    ) u_subordinate (
      .clk  (tgt_clk[T]),
      .rst_n(tgt_rst_n[T]),
      .req  (tgt_req[T]),
      .rsp  (tgt_rsp[T])
    );

    task automatic wait_mgr(int cycles);
      repeat (cycles) @(negedge init_clk[I]);
    endtask

    task automatic wait_sub(int cycles);
      repeat (cycles) @(negedge tgt_clk[T]);
    endtask

    task automatic wait_response(int id, bit write, int beats);
      while (u_manager.beats_of(id, write) < beats) wait_mgr(1);
    endtask

    // Read beats of one ID at the manager, against one expected answer
    function automatic void check_read(int id, longint addr, int beats, int first_error,
                                       logic [1:0] error, bit written, string what);
      int beat;
      beat = 0;
      foreach (u_manager.r_log[i]) begin
        rsp_rec_t r;
        r = u_manager.r_log[i];
        if (r.id != id) continue;
        if (beat >= beats) $fatal(1, "pair %0d %s: R beat %0d of ID %0d is one too many", p, what, beat, id);
        if (r.last != (beat == beats - 1)) $fatal(1, "pair %0d %s: RLAST %0b on beat %0d", p, what, r.last, beat);
        if (beat >= first_error) begin
          if (r.resp != error || r.data != '0) begin
            $fatal(1, "pair %0d %s: beat %0d RRESP %0d data zero %0b, expected RRESP %0d with zero data",
                   p, what, beat, r.resp, r.data == '0, error);
          end
        end else begin
          if (r.resp != 2'b00) $fatal(1, "pair %0d %s: beat %0d RRESP %0d, expected OKAY", p, what, beat, r.resp);
          for (int lane = 0; lane < ManagerBytes; lane++) begin
            longint byte_addr;
            logic [7:0] expected;
            byte_addr = addr + beat * ManagerBytes + lane;
            expected = written ? write_byte(byte_addr) : fresh_byte(byte_addr);
            if (r.data[lane*8+:8] != expected) begin
              $fatal(1, "pair %0d %s: beat %0d byte at 0x%0h is 0x%02h, expected 0x%02h", p, what, beat,
                     byte_addr, r.data[lane*8+:8], expected);
            end
          end
          if ((r.data >> (ManagerBytes * 8)) != '0) $fatal(1, "pair %0d %s: data above the port width", p, what);
        end
        beat++;
      end
      if (beat != beats) $fatal(1, "pair %0d %s: %0d R beats of ID %0d, expected %0d", p, what, beat, id, beats);
    endfunction

    function automatic void check_write(int id, int count, logic [1:0] resp, string what);
      int seen;
      seen = 0;
      foreach (u_manager.b_log[i]) begin
        if (u_manager.b_log[i].id != id) continue;
        seen++;
        if (u_manager.b_log[i].resp != resp) begin
          $fatal(1, "pair %0d %s: BRESP %0d, expected %0d", p, what, u_manager.b_log[i].resp, resp);
        end
      end
      if (seen != count) $fatal(1, "pair %0d %s: %0d B responses of ID %0d, expected %0d", p, what, seen, id, count);
    endfunction

    // Requests at the subordinate, counted per address
    function automatic int taken_at(bit write, longint addr, int len);
      int count;
      ax_rec_t log[$];
      count = 0;
      log = write ? u_subordinate.aw_log : u_subordinate.ar_log;
      foreach (log[i]) begin
        if (log[i].addr != addr) continue;
        count++;
        if (log[i].len != len || log[i].size != $clog2(ManagerBytes) || log[i].burst != 1) begin
          $fatal(1, "pair %0d: %s at 0x%0h has AxLEN %0d AxSIZE %0d AxBURST %0d", p, write ? "AW" : "AR",
                 addr, log[i].len, log[i].size, log[i].burst);
        end
      end
      return count;
    endfunction

    function automatic void check_target(int write2, int read2, int first_read);
      int known;
      if (taken_at(1, Base + Write1, 3) != 1) $fatal(1, "pair %0d: the first write reached the target %0d times", p, taken_at(1, Base + Write1, 3));
      if (taken_at(1, Base + Write2, 3) != write2) $fatal(1, "pair %0d: the held write reached the target %0d times, expected %0d", p, taken_at(1, Base + Write2, 3), write2);
      if (taken_at(1, Base + Fresh, 3) != 1) $fatal(1, "pair %0d: the new write reached the target %0d times", p, taken_at(1, Base + Fresh, 3));
      if (taken_at(0, Base + Read1, 1) != 1) $fatal(1, "pair %0d: the first read reached the target %0d times", p, taken_at(0, Base + Read1, 1));
      if (taken_at(0, Base + Read2, 1) != read2) $fatal(1, "pair %0d: the held read reached the target %0d times, expected %0d", p, taken_at(0, Base + Read2, 1), read2);
      if (taken_at(0, Base + Write1, 1) != first_read) $fatal(1, "pair %0d: the first-cycle read reached the target %0d times, expected %0d", p, taken_at(0, Base + Write1, 1), first_read);
      if (taken_at(0, Base + Fresh, 3) != 1) $fatal(1, "pair %0d: the new read reached the target %0d times", p, taken_at(0, Base + Fresh, 3));
      known = 2 + write2;
      if (u_subordinate.aw_log.size() != known) $fatal(1, "pair %0d: %0d AWs at the target, expected %0d", p, u_subordinate.aw_log.size(), known);
      known = 2 + read2 + first_read;
      if (u_subordinate.ar_log.size() != known) $fatal(1, "pair %0d: %0d ARs at the target, expected %0d", p, u_subordinate.ar_log.size(), known);
      if (u_subordinate.writes.size() != 0) $fatal(1, "pair %0d: %0d writes still owe W beats at the target", p, u_subordinate.writes.size());
    endfunction

    function automatic realtime first_read_accepted();
      foreach (u_manager.ar_log[i]) if (u_manager.ar_log[i].id == 5) return u_manager.ar_log[i].taken;
      $fatal(1, "pair %0d: first-cycle read never accepted", p);
      return 0;
    endfunction

    task automatic run();
      realtime accepted;
      realtime owed_done;
      int first_read;

      // Responses held at the manager
      wait (started[p]);
      wait_mgr(1);
      u_manager.hold_resp = 1;
      u_manager.write(1, Base + Write1, 3);
      u_manager.read(2, Base + Read1, 1);
      while (!(init_rsp[I].b_valid && init_rsp[I].r_valid && u_subordinate.b_taken.exists(Base + Write1)
               && u_subordinate.r_last_taken.exists(Base + Read1))) wait_mgr(1);

      // Requests held at the subordinate, two W beats taken before AWREADY
      wait_sub(1);
      u_subordinate.aw_enable = 0;
      u_subordinate.ar_enable = 0;
      u_subordinate.w_budget = 2;
      u_subordinate.zero_fill_ok = kind == ResetMesh;
      wait_mgr(1);
      u_manager.write(3, Base + Write2, 3);
      u_manager.read(4, Base + Read2, 1);
      while (!(u_subordinate.w_budget == 0 && tgt_req[T].aw_valid && tgt_req[T].w_valid
               && tgt_req[T].ar_valid)) wait_sub(1);
      armed[p] = 1;

      // Access in the first cycle after the release
      case (kind)
        ResetMesh:      @(posedge rst_n);
        ResetInitiator: @(posedge init_rst_n[I]);
        default:        @(posedge tgt_rst_n[T]);
      endcase
      u_manager.read(5, Base + Write1, 1);

      fork
        begin
          wait_mgr(30);
          u_manager.hold_resp = 0;
        end
        begin
          wait_sub(30);
          u_subordinate.aw_enable = 1;
          u_subordinate.ar_enable = 1;
          u_subordinate.w_budget = -1;
        end
      join
      wait_response(5, 0, 2);
      first_done[p] = 1;

      // New write and read of one address
      wait (map_ready);
      wait_mgr(1);
      u_manager.write(6, Base + Fresh, 3);
      wait_response(6, 1, 1);
      wait_mgr(1);
      u_manager.read(7, Base + Fresh, 3);
      wait_response(7, 0, 4);
      repeat (300) @(negedge clk);

      // Outcomes
      accepted = first_read_accepted();
      check_write(6, 1, 2'b00, "new write");
      check_read(7, Base + Fresh, 4, 4, 2'b00, 1, "new read");
      case (kind)
        ResetMesh: begin
          check_write(1, 1, 2'b00, "held B");
          check_write(3, 1, 2'b10, "write held at the target");
          check_read(2, Base + Read1, 2, 1, 2'b10, 0, "held R");
          check_read(4, Base + Read2, 2, 0, 2'b10, 0, "read held at the target");
          check_read(5, Base + Write1, 2, 0, 2'b11, 0, "first-cycle read");
          check_target(1, 1, 0);
          owed_done = 0;
          foreach (u_manager.r_log[i]) if (u_manager.r_log[i].id inside {2, 4} && u_manager.r_log[i].taken > owed_done) owed_done = u_manager.r_log[i].taken;
          foreach (u_manager.b_log[i]) if (u_manager.b_log[i].id inside {1, 3} && u_manager.b_log[i].taken > owed_done) owed_done = u_manager.b_log[i].taken;
          if (accepted <= owed_done) $fatal(1, "pair %0d: first-cycle read accepted at %0t before the owed completions ended at %0t", p, accepted, owed_done);
          owed_done = u_subordinate.b_taken[Base + Write2];
          if (u_subordinate.r_last_taken[Base + Read2] > owed_done) owed_done = u_subordinate.r_last_taken[Base + Read2];
          foreach (u_subordinate.aw_log[i]) if (u_subordinate.aw_log[i].addr == Base + Fresh && u_subordinate.aw_log[i].shown <= owed_done) $fatal(1, "pair %0d: new AW presented before the owed responses arrived", p);
          foreach (u_subordinate.ar_log[i]) if (u_subordinate.ar_log[i].addr == Base + Fresh && u_subordinate.ar_log[i].shown <= owed_done) $fatal(1, "pair %0d: new AR presented before the owed responses arrived", p);
          $display("pair %0d: %0d zero-strobe W beats completed the held write", p, u_subordinate.zero_beats);
        end
        ResetInitiator: begin
          check_write(1, 0, 2'b00, "held B");
          check_write(3, 0, 2'b00, "write held at the target");
          check_read(2, Base + Read1, 0, 0, 2'b00, 0, "held R");
          check_read(4, Base + Read2, 0, 0, 2'b00, 0, "read held at the target");
          check_read(5, Base + Write1, 2, 2, 2'b00, 1, "first-cycle read");
          check_target(1, 1, 1);
          if (u_subordinate.zero_beats != 0) $fatal(1, "pair %0d: %0d zero-strobe W beats after the initiator reset", p, u_subordinate.zero_beats);
          owed_done = u_subordinate.b_taken[Base + Write2];
          if (u_subordinate.r_last_taken[Base + Read2] > owed_done) owed_done = u_subordinate.r_last_taken[Base + Read2];
          if (accepted <= owed_done) $fatal(1, "pair %0d: first-cycle read accepted at %0t before the held transactions ended at %0t", p, accepted, owed_done);
        end
        default: begin
          check_write(1, 1, 2'b00, "held B");
          check_write(3, 1, 2'b10, "write held at the target");
          check_read(2, Base + Read1, 2, 2, 2'b00, 0, "held R");
          check_read(4, Base + Read2, 2, 0, 2'b10, 0, "read held at the target");
          first_read = taken_at(0, Base + Write1, 1);
          if (first_read == 0) check_read(5, Base + Write1, 2, 0, 2'b10, 0, "first-cycle read");
          else check_read(5, Base + Write1, 2, 2, 2'b00, 1, "first-cycle read");
          check_target(0, 0, first_read);
          $display("pair %0d: first-cycle read %s", p, first_read ? "performed" : "answered with SLVERR");
        end
      endcase
      finished[p] = 1;
    endtask

    initial run();
  end

  // Test sequence
  initial begin
    string name;
    int rdata;
    bit slverr;
    int waits;

    if (!$value$plusargs("test=%s", name)) name = "mesh";
    case (name)
      "mesh":      kind = ResetMesh;
      "initiator": kind = ResetInitiator;
      "target":    kind = ResetTarget;
      default:     $fatal(1, "unknown +test=%s", name);
    endcase
    if (!(Cfg.InitAsync[PairInit[0]] && Cfg.TgtAsync[PairTgt[0]] && !Cfg.InitAsync[PairInit[1]]
          && !Cfg.TgtAsync[PairTgt[1]])) begin
      $fatal(1, "port pairs do not match the build's clocking");
    end

    started = '0;
    armed = '0;
    first_done = '0;
    finished = '0;
    map_ready = 0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    rst_n = 1'b1;
    init_rst_n = '1;
    tgt_rst_n = '1;

    // Power-on reset, asserted by an edge so that every flop with asynchronous reset sees it
    #0.1;
    rst_n = 1'b0;
    init_rst_n = '0;
    tgt_rst_n = '0;
    repeat (10) @(posedge clk);
    #0.7 rst_n = 1'b1;
    init_rst_n = '1;
    tgt_rst_n = '1;
    repeat (10) @(posedge clk);
    apb_expect('h01C, 32'h0009_0006);
    program_map();
    started = '1;

    // Reset of one domain while every channel is held
    wait (armed == '1);
    repeat (5) @(posedge clk);
    #($urandom_range(2000) / 1000.0);
    $display("%s reset asserted at mesh cycle %0d", name, mesh_cycle);
    case (kind)
      ResetMesh: rst_n = 1'b0;
      ResetInitiator: for (int pair = 0; pair < Pairs; pair++) init_rst_n[PairInit[pair]] = 1'b0;
      default: for (int pair = 0; pair < Pairs; pair++) tgt_rst_n[PairTgt[pair]] = 1'b0;
    endcase
    repeat (4) @(posedge clk);
    case (kind)
      ResetMesh: begin
        @(negedge clk);
        rst_n = 1'b1;
        apb_access(0, 'h108, 0, rdata, slverr, waits);
        if (slverr || rdata != 0 || waits == 0) begin
          $fatal(1, "APB read in the first cycle after the mesh reset: 0x%08x PSLVERR %0b after %0d waits",
                 rdata, slverr, waits);
        end
      end
      ResetInitiator: begin
        fork
          begin @(negedge init_clk[PairInit[0]]); init_rst_n[PairInit[0]] = 1'b1; end
          begin @(negedge init_clk[PairInit[1]]); init_rst_n[PairInit[1]] = 1'b1; end
        join
      end
      default: begin
        fork
          begin @(negedge tgt_clk[PairTgt[0]]); tgt_rst_n[PairTgt[0]] = 1'b1; end
          begin @(negedge tgt_clk[PairTgt[1]]); tgt_rst_n[PairTgt[1]] = 1'b1; end
        join
      end
    endcase
    $display("%s reset released at mesh cycle %0d", name, mesh_cycle);

    wait (first_done == '1);
    if (kind == ResetMesh) program_map();
    map_ready = 1;
    wait (finished == '1);

    // Made-up responses are neither logged nor counted
    apb_expect('h040, 0);
    apb_expect('h03C, kind == ResetMesh ? Pairs : 0);

    $display("TEST PASSED");
    $finish;
  end

endmodule

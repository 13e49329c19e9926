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
  wire  [Pairs-1:0] armed;
  wire  [Pairs-1:0] first_done;
  wire  [Pairs-1:0] finished;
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

  // One initiator and its target per pair
  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    gx_reset_pair #(
      .Pair        (p),
      .Init        (PairInit[p]),
      .Tgt         (PairTgt[p]),
      .Base        (window(p)),
      .ManagerBytes(8 << Cfg.InitWidth[PairInit[p]]),
      .SubBytes    (8 << Cfg.TgtWidth[PairTgt[p]])
    ) u_pair (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_clk  (init_clk[PairInit[p]]),
      .init_rst_n(init_rst_n[PairInit[p]]),
      .tgt_clk   (tgt_clk[PairTgt[p]]),
      .tgt_rst_n (tgt_rst_n[PairTgt[p]]),
      .init_req  (init_req[PairInit[p]]),
      .init_rsp  (init_rsp[PairInit[p]]),
      .tgt_req   (tgt_req[PairTgt[p]]),
      .tgt_rsp   (tgt_rsp[PairTgt[p]]),
      .kind      (kind),
      .started   (started[p]),
      .map_ready (map_ready),
      .armed     (armed[p]),
      .first_done(first_done[p]),
      .finished  (finished[p])
    );
  end

  // The mesh reset clears its registers only at the second clock edge after
  // power-on, and they hold the seed's values until then, so the assertions
  // start after that edge
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    #0.1;
    $asserton;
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
        // Long enough for every port to close before the release, so that the
        // first-cycle access completes normally
        repeat (6) @(posedge clk);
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

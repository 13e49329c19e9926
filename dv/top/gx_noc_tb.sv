// Top-level testbench of gx_noc: managers, subordinates and APB against the reference model
module gx_noc_tb;
  import gx_pkg::*;
  import gx_axi_pkg::*;
  import gx_tb_pkg::*;

  // Build under test
`ifdef GX_LARGE
`ifdef GX_SAME_CLK
  localparam gx_cfg_t Cfg = GxCfgLargeSameClk;
  localparam string BuildName = "large, same clock";
`else
  localparam gx_cfg_t Cfg = GxCfgLarge;
  localparam string BuildName = "large";
`endif
`else
`ifdef GX_SAME_CLK
  localparam gx_cfg_t Cfg = GxCfgSmallSameClk;
  localparam string BuildName = "small, same clock";
`else
  localparam gx_cfg_t Cfg = GxCfgSmall;
  localparam string BuildName = "small";
`endif
`endif

  localparam int Nodes = Cfg.MeshX * Cfg.MeshY;
  localparam int MeshPeriodPs = 2600;
  localparam int ApbReadWaits = 2;
  localparam int ApbWriteWaits = 2;

  // Clocks and resets
  logic             clk;
  logic             rst_n;
  logic [Nodes-1:0] init_osc;
  logic [Nodes-1:0] tgt_osc;
  wire  [Nodes-1:0] init_clk;
  wire  [Nodes-1:0] tgt_clk;
  logic [Nodes-1:0] init_rst_n;
  logic [Nodes-1:0] tgt_rst_n;

  // AXI ports
  wire gx_axi_req512_t [Nodes-1:0] init_req;
  wire gx_axi_rsp512_t [Nodes-1:0] init_rsp;
  wire gx_axi_req512_t [Nodes-1:0] tgt_req;
  wire gx_axi_rsp512_t [Nodes-1:0] tgt_rsp;

  // APB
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

  // Test settings
  string  test_name;
  string  target_name;
  int     txns_per_node;
  int     rounds;
  int     use_crit;
  int     ids_per_node;
  longint max_cycles;
  longint stall_limit;
  bit     apb_after_reset;
  longint apb_setup_cycle;  // mesh_cycle at the edge that starts the last setup phase
  longint page_prefix;
  int     region_targets[16];

  // Anchoring settings expected at the mesh ports, sampled at the falling clock edge
  bit                                  watch_settings;
  longint                              settings_edge;
  int                                  settings_clearing;
  logic [AnchorTimeoutWidth-1:0]       expected_timeout;
  logic [Nodes-1:0][NumPorts-1:0]      expected_en;
  longint                              pending_edge[$];
  int                                  pending_offset[$];
  int                                  pending_value[$];
  longint                              settings_checked;
  int                                  settings_taken;
  int                                  settings_ignored;
  int                                  settings_in_traffic;
  int                                  probe_tags;
  int                                  edge_writes;
  int                                  missing_writes;

  function automatic int port_bytes(logic [1:0] code);
    return 8 << code;
  endfunction

  // Port clocks drawn by the clock spread tests, zero otherwise
  int  spread_init_ps[Nodes] = '{default: 0};
  int  spread_tgt_ps[Nodes] = '{default: 0};
  int  jitter_pct = 0;
  bit  clocks_drawn = 0;

  function automatic int init_period_ps(int node);
    if (spread_init_ps[node] != 0) return spread_init_ps[node];
    return Cfg.InitAsync[node] ? 2300 + (node * 137 + 61) % 601 : MeshPeriodPs;
  endfunction

  function automatic int tgt_period_ps(int node);
    if (spread_tgt_ps[node] != 0) return spread_tgt_ps[node];
    return Cfg.TgtAsync[node] ? 2300 + (node * 271 + 379) % 601 : MeshPeriodPs;
  endfunction

  // One half period, in ns, varied by up to jitter_pct percent either way
  function automatic real half_period(int period_ps);
    int swing;
    if (jitter_pct == 0) return period_ps / 2000.0;
    swing = period_ps * jitter_pct / 200;
    return (period_ps / 2 + $urandom_range(2 * swing) - swing) / 1000.0;
  endfunction

  // DUT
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

  // One VC buffer, one packet
`ifndef GX_NO_PROBES
  bind gx_mesh gx_tb_vc_monitor #(
    .Cfg   (Cfg),
    .sent_t(type(link_sent_ctl)),
    .rev_t (type(link_rev))
  ) u_vc_monitor (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_sent_ctl(link_sent_ctl),
    .link_rev     (link_rev)
  );
`endif

  // Mesh clock
  initial begin
    clk = 1'b0;
    forever #(MeshPeriodPs / 2000.0) clk = ~clk;
  end

  // Ports, each with its own clock where the build makes it asynchronous
  for (genvar n = 0; n < Nodes; n++) begin : g_node
    initial begin
      init_osc[n] = 1'b0;
      if ($test$plusargs("clock_spread")) wait (clocks_drawn);
      #($urandom_range(999) / 1000.0);
      forever #(half_period(init_period_ps(n))) init_osc[n] = ~init_osc[n];
    end

    initial begin
      tgt_osc[n] = 1'b0;
      if ($test$plusargs("clock_spread")) wait (clocks_drawn);
      #($urandom_range(999) / 1000.0);
      forever #(half_period(tgt_period_ps(n))) tgt_osc[n] = ~tgt_osc[n];
    end

    assign init_clk[n] = Cfg.InitAsync[n] ? init_osc[n] : clk;
    assign tgt_clk[n] = Cfg.TgtAsync[n] ? tgt_osc[n] : clk;

    gx_tb_manager #(
      .Node     (n),
      .Nodes    (Nodes),
      .PortBytes(8 << Cfg.InitWidth[n])
    ) u_manager (
      .clk  (init_clk[n]),
      .rst_n(init_rst_n[n]),
      .req  (init_req[n]),
      .rsp  (init_rsp[n])
    );

    gx_tb_subordinate #(
      .Node     (n),
      .PortBytes(8 << Cfg.TgtWidth[n]),
      .IdShare  (Cfg.RetIdShare)
    ) u_subordinate (
      .clk  (tgt_clk[n]),
      .rst_n(tgt_rst_n[n]),
      .req  (tgt_req[n]),
      .rsp  (tgt_rsp[n])
    );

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

  // Watchdogs
  always @(posedge clk) begin
    mesh_cycle++;
    if (mesh_cycle > max_cycles) begin
      report_ports();
      fail($sformatf("cycle watchdog: %0d mesh cycles", max_cycles));
    end
    if (mesh_cycle % 64 == 0 && mesh_cycle - progress_cycle > stall_limit) begin
      int outstanding;
      bit waiting;
      outstanding = 0;
      waiting = 0;
      for (int node = 0; node < Nodes; node++) begin
        outstanding += gx_model_outstanding(node);
        if (!manager_idle[node]) waiting = 1;
      end
      if (outstanding != 0 || waiting) begin
        report_ports();
        fail($sformatf("no handshake at any port for %0d mesh cycles with %0d transactions outstanding",
                       stall_limit, outstanding));
      end
    end
  end

  function automatic void report_ports();
    gx_model_dump(-1, 12);
    for (int node = 0; node < Nodes; node++) begin
      $display("node %0d: manager idle %0b (AR %0b/%0b AW %0b/%0b W %0b/%0b), subordinate idle %0b, %0d outstanding, %0d owed at the target",
               node, manager_idle[node], init_req[node].ar_valid, init_rsp[node].ar_ready,
               init_req[node].aw_valid, init_rsp[node].aw_ready, init_req[node].w_valid,
               init_rsp[node].w_ready, subordinate_idle[node], gx_model_outstanding(node),
               gx_model_owed(node));
    end
  endfunction

  // Anchoring settings at the mesh

  function automatic void reset_settings();
    expected_timeout = AnchorTimeoutWidth'(16);
    for (int node = 0; node < Nodes; node++) expected_en[node] = 5'h1F;
    pending_edge.delete();
    pending_offset.delete();
    pending_value.delete();
  endfunction

  function automatic void check_settings(string when);
`ifdef GX_NO_PROBES
    fail($sformatf("%s: the settings at the mesh are internal signals, which a netlist does not keep",
                   when));
`else
    if (dut.u_mesh.anchor_timeout !== expected_timeout) begin
      fail($sformatf("%s: mesh anchor_timeout %0d, expected %0d", when, dut.u_mesh.anchor_timeout,
                     expected_timeout));
    end
    for (int node = 0; node < Nodes; node++) begin
      if (dut.u_mesh.anchor_en[node] !== expected_en[node]) begin
        fail($sformatf("%s: mesh anchor_en[%0d] 0x%02x, expected 0x%02x", when, node,
                       dut.u_mesh.anchor_en[node], expected_en[node]));
      end
    end
`endif
    settings_checked++;
  endfunction

  // The fields sit in byte 0, so only PSTRB[0] matters. A write is due at the mesh in the cycle
  // after its access phase ends, which is the next falling edge from here.
  function automatic void expect_setting(int addr, int data, int strb);
    int offset;
    int value;
    int model_value;
    int mask;
    offset = addr & 'hFFC;
    if (offset != 'h050 && !(offset >= 'h200 && offset < 'h200 + 4 * Nodes)) return;
    if (!strb[0]) begin
      settings_ignored++;
      return;
    end
    value = offset == 'h050 ? data & 'hFF : data & 'h1F;
    void'(gx_model_apb_read(offset, model_value, mask));
    if ((model_value & mask) != value) begin
      fail($sformatf("testbench and model disagree on register 0x%03x: 0x%0x and 0x%0x", offset, value,
                     model_value & mask));
    end
    pending_edge.push_back(settings_edge + 1);
    pending_offset.push_back(offset);
    pending_value.push_back(value);
    settings_taken++;
  endfunction

  // Only the settings test forks this. A static process would shift the random streams of the
  // managers and subordinates in every other test.
  // Under Verilator the tasks marked no_inline_task stay calls. Inlined into the main
  // initial block they made one C++ function too large to compile in minutes.
  task automatic watch_settings_at_mesh();
    settings_edge = 0;
    settings_clearing = 0;
    settings_checked = 0;
    settings_taken = 0;
    settings_ignored = 0;
    settings_in_traffic = 0;
    probe_tags = 0;
    edge_writes = 0;
    missing_writes = 0;
    reset_settings();
    fork
      forever begin
        @(negedge rst_n);
        reset_settings();
      end
      // The mesh logic is cleared at the second edge of a reset, and the
      // settings are compared from the cycle after it
      forever begin
        @(negedge rst_n);
        settings_clearing = 2;
      end
      forever begin
        @(posedge clk);
        if (settings_clearing != 0) settings_clearing--;
      end
      begin
        @(negedge rst_n);
        repeat (2) @(posedge clk);
        #0.1;
        check_settings("two edges after rst_n falls");
        forever begin
          @(negedge clk);
          settings_edge++;
          while (pending_edge.size() != 0 && pending_edge[0] <= settings_edge) begin
            if (pending_offset[0] == 'h050) expected_timeout = AnchorTimeoutWidth'(pending_value[0]);
            else expected_en[(pending_offset[0] - 'h200) / 4] = NumPorts'(pending_value[0]);
            void'(pending_edge.pop_front());
            void'(pending_offset.pop_front());
            void'(pending_value.pop_front());
          end
          if (settings_clearing == 0) begin
            check_settings($sformatf("%s cycle %0d", rst_n ? "mesh" : "reset", settings_edge));
          end
        end
      end
    join_none
  endtask

  // APB master

  task automatic apb_access(bit write, int addr, int data, int strb, output int rdata,
                            output bit slverr, output int waits);
    /*verilator no_inline_task*/
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= 12'(addr) | 12'($urandom_range(3));
    apb_pwdata <= data;
    apb_pstrb <= 4'(strb);
    apb_pprot <= 3'($urandom());
    @(negedge clk);
    apb_setup_cycle = mesh_cycle;
    @(posedge clk);
    apb_penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_pready) break;
      waits++;
      if (waits > 64) fail($sformatf("APB access to 0x%03x never completes", addr));
    end
    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(int addr, int data, int strb = 15);
    /*verilator no_inline_task*/
    int rdata;
    bit slverr;
    int waits;
    int expected;
    apb_access(1, addr, data, strb, rdata, slverr, waits);
    expected = gx_model_apb_write(addr, data, strb);
    if (slverr != expected[0]) begin
      fail($sformatf("APB write 0x%03x: PSLVERR %0b, expected %0b", addr, slverr, expected[0]));
    end
    if (watch_settings) expect_setting(addr, data, strb);
    if (!apb_after_reset && !expected[0] && waits != ApbWriteWaits) begin
      late_fail("APB write wait", $sformatf("APB write 0x%03x: PREADY low for %0d access cycles, expected %0d",
                                            addr, waits, ApbWriteWaits));
    end
  endtask

  task automatic apb_read(int addr, output int data);
    /*verilator no_inline_task*/
    bit slverr;
    int waits;
    int expected;
    int mask;
    int expected_error;
    apb_access(0, addr, $urandom(), 0, data, slverr, waits);
    expected_error = gx_model_apb_read(addr, expected, mask);
    if (slverr != expected_error[0]) begin
      fail($sformatf("APB read 0x%03x: PSLVERR %0b, expected %0b", addr, slverr, expected_error[0]));
    end
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("APB read 0x%03x: 0x%08x, expected 0x%08x under mask 0x%08x", addr, data,
                     expected, mask));
    end
    if (!apb_after_reset && waits != ApbReadWaits) begin
      late_fail("APB read wait", $sformatf("APB read 0x%03x: %0d wait states, expected %0d", addr, waits,
                                           ApbReadWaits));
    end
  endtask

  task automatic apb_check(int addr);
    /*verilator no_inline_task*/
    int data;
    apb_read(addr, data);
  endtask

  // Reset control

  task automatic release_port_resets();
    fork
      for (int node = 0; node < Nodes; node++) begin
        fork
          automatic int n = node;
          begin
            #($urandom_range(9999) / 1000.0);
            init_rst_n[n] = 1'b1;
          end
          begin
            #($urandom_range(9999) / 1000.0);
            tgt_rst_n[n] = 1'b1;
          end
        join_none
      end
    join
    wait fork;
  endtask

  task automatic power_on_reset();
    /*verilator no_inline_task*/
    repeat (12) @(posedge clk);
    #($urandom_range(2000) / 1000.0);
    rst_n = 1'b1;
    release_port_resets();
    repeat (12) @(posedge clk);
  endtask

  // Idle: every BFM and the model have nothing left
  function automatic bit all_idle();
    for (int node = 0; node < Nodes; node++) begin
      if (!manager_idle[node] || !subordinate_idle[node]) return 0;
      if (gx_model_outstanding(node) != 0 || gx_model_owed(node) != 0) return 0;
      if (read_queue[node].size() != 0 || write_queue[node].size() != 0) return 0;
      if (random_reads[node] != 0 || random_writes[node] != 0) return 0;
    end
    return 1;
  endfunction

  task automatic wait_idle(string phase);
    /*verilator no_inline_task*/
    int calm;
    calm = 0;
    while (calm < 40) begin
      @(posedge clk);
      calm = all_idle() ? calm + 1 : 0;
    end
    gx_model_collect();
    if (!quiet) begin
      $display("%s: idle at mesh cycle %0d, %0d reads and %0d writes so far", phase, mesh_cycle,
               gx_model_stat(StatReads), gx_model_stat(StatWrites));
    end
  endtask

  // Registers

  task automatic register_sweep();
    /*verilator no_inline_task*/
    int data;
    int unlisted[$];

    // Build identification and reset values
    for (int addr = 'h000; addr <= 'h01C; addr += 4) apb_check(addr);
    apb_check('h020);
    apb_check('h024);
    apb_check('h030);
    apb_check('h03C);
    apb_check('h048);
    apb_check('h050);
    for (int k = 0; k < Cfg.NumRegions; k += 3) begin
      apb_check('h100 + 16 * k);
      apb_check('h104 + 16 * k);
      apb_check('h108 + 16 * k);
    end
    for (int node = 0; node < Nodes; node += 2) begin
      apb_check('h200 + 4 * node);
      apb_check('h300 + 8 * node);
      apb_check('h304 + 8 * node);
    end

    // Read back with byte strobes
    for (int pass = 0; pass < 6; pass++) begin
      int k;
      k = $urandom_range(Cfg.NumRegions - 1);
      apb_write('h100 + 16 * k, $urandom(), $urandom_range(15));
      apb_check('h100 + 16 * k);
      apb_write('h104 + 16 * k, $urandom(), $urandom_range(15));
      apb_check('h104 + 16 * k);
      apb_write('h108 + 16 * k, $urandom() & 'h7FFF_FFFF, $urandom_range(15));
      apb_check('h108 + 16 * k);
    end
    apb_write('h300, $urandom(), 15);
    apb_check('h300);
    apb_write('h300, 15, 15);
    apb_write('h000, $urandom(), 15);
    apb_check('h000);

    // Offsets the build does not have
    unlisted = '{'h028, 'h02C, 'h04C, 'h054, 'h10C, 'h0FC, 'h500, 'hFFC};
    if (Cfg.NumRegions < 16) unlisted.push_back('h100 + 16 * Cfg.NumRegions);
    unlisted.push_back('h200 + 4 * Nodes);
    unlisted.push_back('h300 + 8 * Nodes);
    unlisted.push_back('h404 + 8 * Nodes);
    foreach (unlisted[i]) begin
      apb_check(unlisted[i]);
      apb_write(unlisted[i], $urandom(), 15);
    end

    // Tables back to their reset values
    for (int k = 0; k < Cfg.NumRegions; k++) begin
      apb_write('h108 + 16 * k, 0);
      apb_write('h100 + 16 * k, 0);
      apb_write('h104 + 16 * k, 0);
    end
    apb_read('h000, data);
  endtask

  task automatic check_error_log(string phase);
    /*verilator no_inline_task*/
    if (!quiet) begin
      $display("%s: EXOKAY on %0d read pieces (%0d of them with error beats) and %0d writes", phase,
               gx_model_stat(StatExokayReads), gx_model_stat(StatExokayWithError),
               gx_model_stat(StatExokayWrites));
    end
    apb_check('h03C);
    apb_check('h040);
    apb_check('h044);
    apb_check('h020);
    apb_check('h030);
    apb_check('h034);
    apb_check('h038);
    @(posedge clk);
    if (irq !== gx_model_irq()) fail($sformatf("%s: irq %0b, expected %0b", phase, irq, gx_model_irq()));
  endtask

  // Address map

  function automatic void clear_pages();
    for (int node = 0; node < Nodes; node++) mapped_pages[node].delete();
    unmapped_pages.delete();
  endfunction

  // Sort a page into the target it decodes to, with the table now in effect
  function automatic void classify_page(longint page);
    int target;
    target = gx_model_decode(page << 12);
    if (target >= 0) mapped_pages[target].push_back(page);
    else unmapped_pages.push_back(page);
  endfunction

  task automatic program_region(int k, longint base, longint limit, int target, bit enable);
    /*verilator no_inline_task*/
    apb_write('h108 + 16 * k, 0);
    apb_write('h100 + 16 * k, int'(base));
    apb_write('h104 + 16 * k, int'(limit));
    apb_write('h108 + 16 * k, (enable ? 32'h8000_0000 : 0) | target);
  endtask

  // Disjoint page windows of 16 pages per region index, at a random high address
  function automatic longint window_page(int k, int page);
    return (page_prefix << 8) + longint'(16 * k + page);
  endfunction

  task automatic program_random_map();
    /*verilator no_inline_task*/
    int order[16];
    int kinds[16];
    int specials;
    longint pages[$];
    page_prefix = longint'($urandom_range(32'hFFFFF)) & 64'hFFFFF;
    clear_pages();

    // Targets of the normal regions, in a random order
    for (int k = 0; k < 16; k++) order[k] = k % Nodes;
    order.shuffle();
    specials = Cfg.NumRegions - Nodes;
    if (specials < 4) specials = 4;
    for (int k = 0; k < Cfg.NumRegions; k++) kinds[k] = 0;
    for (int k = Cfg.NumRegions - specials; k < Cfg.NumRegions; k++) begin
      kinds[k] = (k - (Cfg.NumRegions - specials)) % 4 + 1;
    end

    for (int k = 0; k < Cfg.NumRegions; k++) begin
      int size;
      int target;
      int other;
      longint base;
      longint limit;
      size = $urandom_range(6, 1);
      target = order[k % 16];
      base = window_page(k, $urandom_range(3));
      limit = base + size - 1;
      case (kinds[k])
        1, 2: begin
          // Overlaps a normal region: the lower index wins where both match
          other = $urandom_range(Cfg.NumRegions - specials - 1);
          base = window_page(other, 4) - 2;
          limit = base + 5;
          target = $urandom_range(Nodes - 1);
          program_region(k, base, limit, target, 1);
        end
        3: program_region(k, base, limit, target, 0);
        4: program_region(k, base + 3, base, target, 1);
        default: program_region(k, base, limit, target, 1);
      endcase
      region_targets[k] = target;
      for (longint page = base - 2; page <= base + 8; page++) pages.push_back(page);
    end
    pages.push_back((longint'($urandom_range(32'hFFFF)) << 12) + 3);
    pages.push_back(0);
    foreach (pages[i]) classify_page(pages[i]);
    report_map();
  endtask

  // One region per target, 16 pages each, so every node can own a page at every target
  task automatic program_plain_map();
    /*verilator no_inline_task*/
    page_prefix = longint'($urandom_range(32'hFFFFF)) & 64'hFFFFF;
    clear_pages();
    for (int k = 0; k < Cfg.NumRegions; k++) begin
      if (k < Nodes) begin
        program_region(k, window_page(k, 0), window_page(k, 15), k, 1);
        for (int page = 0; page < 16; page++) mapped_pages[k].push_back(window_page(k, page));
      end else begin
        program_region(k, 0, 0, 0, 0);
      end
    end
    unmapped_pages.push_back(window_page(Nodes, 0));
    unmapped_pages.push_back(window_page(Nodes + 1, 7));
  endtask

  function automatic void report_map();
    string text;
    if (quiet) return;
    text = "";
    for (int node = 0; node < Nodes; node++) begin
      text = {text, $sformatf(" %0d:%0d", node, mapped_pages[node].size())};
    end
    $display("address map: pages per target%s, %0d unmapped pages", text, unmapped_pages.size());
  endfunction

  task automatic randomize_anchoring();
    /*verilator no_inline_task*/
    for (int node = 0; node < Nodes; node++) apb_write('h200 + 4 * node, $urandom_range(31));
    apb_write('h050, $urandom_range(40));
  endtask

  task automatic set_error_windows(int pct);
    /*verilator no_inline_task*/
    error_pct = pct;
    for (int node = 0; node < Nodes; node++) begin
      if (percent(30)) begin
        error_low[node] = 0;
        error_high[node] = 4096;
      end else begin
        error_low[node] = $urandom_range(3071);
        error_high[node] = error_low[node] + 1024;
      end
    end
  endtask

  // Critical class for qos 8 and above at every initiator
  task automatic enable_critical();
    /*verilator no_inline_task*/
    for (int node = 0; node < Nodes; node++) begin
      apb_write('h300 + 8 * node, 8);
      apb_write('h304 + 8 * node, (18 << 16) | 256);
    end
  endtask

  task automatic start_random(int count);
    /*verilator no_inline_task*/
    for (int node = 0; node < Nodes; node++) begin
      random_reads[node] = count / 2 + $urandom_range(count / 4);
      random_writes[node] = count / 2 + $urandom_range(count / 4);
    end
  endtask

  function automatic int narrowest_target();
    int best;
    best = 0;
    for (int node = 1; node < Nodes; node++) if (Cfg.TgtWidth[node] < Cfg.TgtWidth[best]) best = node;
    return best;
  endfunction

  function automatic void summary(string phase);
    $display("%s: %0d reads, %0d writes, %0d unmapped, %0d pieces; target side %0d pieces, %0d W beats, %0d R beats, %0d B",
             phase, gx_model_stat(StatReads), gx_model_stat(StatWrites),
             gx_model_stat(StatUnmapped), gx_model_stat(StatPieces),
             gx_model_stat(StatTgtPieces), gx_model_stat(StatTgtWbeats),
             gx_model_stat(StatTgtRbeats), gx_model_stat(StatTgtBresps));
  endfunction

  // Tests

  task automatic run_random();
    /*verilator no_inline_task*/
    set_error_windows(15);
    exokay_pct = 2;
    if (use_crit) begin
      enable_critical();
      qos_high_pct = 30;
    end
    for (int round = 0; round < rounds; round++) begin
      program_random_map();
      randomize_anchoring();
      start_random(txns_per_node);
      wait_idle($sformatf("random round %0d", round));
      check_error_log($sformatf("random round %0d", round));
    end
  endtask

  // Every node writes multi-piece bursts to one slow target at once (the design review, R1)
  task automatic run_split_writes();
    /*verilator no_inline_task*/
    int target;
    program_plain_map();
    target = narrowest_target();
    if (use_crit) enable_critical();
    aw_ready_pct = 25;
    w_ready_pct = 40;
    latency_min = 20;
    latency_max = 80;
    $display("split writes: every node writes to target %0d (%0d-bit port)", target,
             port_bytes(Cfg.TgtWidth[target]) * 8);
    for (int round = 0; round < rounds; round++) begin
      for (int node = 0; node < Nodes; node++) begin
        for (int index = 0; index < ids_per_node; index++) begin
          gx_txn_t txn;
          int bytes;
          int z;
          txn = make_burst(node, Nodes, 1, mapped_pages[target][(node + 5 * index) % 16],
                           port_bytes(Cfg.InitWidth[node]), id_map[node][index]);
          txn.burst = BurstIncr;
          txn.size = Cfg.InitWidth[node] + 3;
          z = 1 << txn.size;
          bytes = 1024;
          txn.len = bytes / z - 1;
          txn.addr = (txn.addr & ~longint'('hFFF)) + longint'(1024 * ((node + index) % 4));
          txn.qos = use_crit && index == 1 ? 4'd12 : 4'd2;
          txn.lock = 0;
          write_queue[node].push_back(txn);
        end
      end
      wait_idle($sformatf("split writes round %0d", round));

      // Read every burst back, checked against the writes as the target performed them
      for (int node = 0; node < Nodes; node++) begin
        for (int index = 0; index < ids_per_node; index++) begin
          gx_txn_t txn;
          txn = make_burst(node, Nodes, 0, mapped_pages[target][(node + 5 * index) % 16],
                           port_bytes(Cfg.InitWidth[node]), id_map[node][index]);
          txn.burst = BurstIncr;
          txn.size = Cfg.InitWidth[node] + 3;
          txn.len = 1024 / (1 << txn.size) - 1;
          txn.addr = (txn.addr & ~longint'('hFFF)) + longint'(1024 * ((node + index) % 4));
          txn.qos = 4'd2;
          read_queue[node].push_back(txn);
        end
      end
      wait_idle($sformatf("split writes read back %0d", round));
    end
  endtask

  // Same-ID writes to one address, then a read, with the subordinates reordering IDs (R3)
  task automatic same_id_sequence(int node, int round);
    /*verilator no_inline_task*/
    gx_txn_t first;
    gx_txn_t second;
    gx_txn_t noise;
    gx_txn_t read;
    int target;
    longint page;
    int port;
    int tag;
    int z;
    port = port_bytes(Cfg.InitWidth[node]);
    target = $urandom_range(Nodes - 1);
    page = mapped_pages[target][node];
    first = make_burst(node, Nodes, 1, page, port, id_map[node][0]);
    first.len = first.burst == BurstWrap ? first.len : $urandom_range(15);
    first.lock = 0;
    z = 1 << first.size;
    if (first.burst == BurstWrap) first.addr = (page << 12) + longint'($urandom_range(1023) / z * z);
    else first.addr = (page << 12) + longint'($urandom_range(1023));
    if (first.burst != BurstFixed && first.burst != BurstWrap) first.addr -= first.addr % z;
    tag = 100000 + 1000 * node + 2 * round;
    first.tag = tag;
    second = first;
    second.strobe_mode = 0;
    second.tag = tag + 1;
    write_queue[node].push_back(first);
    for (int index = 1; index < 4; index++) begin
      noise = make_burst(node, Nodes, percent(50), page, port, id_map[node][index]);
      noise.addr = (page << 12) + 2048 + longint'($urandom_range(1023));
      noise.addr -= noise.addr % (1 << noise.size);
      noise.len = noise.burst == BurstWrap ? noise.len : $urandom_range(15);
      if (noise.write) write_queue[node].push_back(noise);
      else read_queue[node].push_back(noise);
      if (index == 2) write_queue[node].push_back(second);
    end
    while (!(handle_of_tag.exists(tag + 1) && gx_model_txn_done(handle_of_tag[tag])
             && gx_model_txn_done(handle_of_tag[tag + 1]))) begin
      @(posedge clk);
    end
    read = second;
    read.write = 0;
    read.id = id_map[node][$urandom_range(id_pool - 1)];
    read.tag = -1;
    read.match_tag = tag + 1;
    read.lock = 0;
    read_queue[node].push_back(read);
  endtask

  task automatic run_same_id();
    program_plain_map();
    interleave_pct = 60;
    latency_min = 1;
    latency_max = 90;
    for (int round = 0; round < rounds; round++) begin
      for (int node = 0; node < Nodes; node++) begin
        fork
          automatic int n = node;
          automatic int r = round;
          same_id_sequence(n, r);
        join_none
      end
      wait fork;
      wait_idle($sformatf("same-ID round %0d", round));
    end
  endtask

  // Random strobes and per-beat errors, then the error log one event at a time (R4)
  task automatic run_errors();
    /*verilator no_inline_task*/
    gx_txn_t txn;
    int source;
    int target;
    program_random_map();
    set_error_windows(35);
    exokay_pct = 5;
    strobe_full_pct = 10;
    strobe_sparse_pct = 40;
    for (int round = 0; round < rounds; round++) begin
      start_random(txns_per_node);
      wait_idle($sformatf("errors round %0d", round));
      check_error_log($sformatf("errors round %0d", round));
    end
    error_pct = 0;
    exokay_pct = 0;
    program_plain_map();

    // Unmapped read, kind 1, with the interrupt
    apb_write('h048, 3);
    apb_write('h024, 7);
    check_error_log("cleared log");
    source = $urandom_range(Nodes - 1);
    txn = make_burst(source, Nodes, 0, unmapped_pages[0], port_bytes(Cfg.InitWidth[source]),
                     id_map[source][0]);
    txn.addr = (unmapped_pages[0] << 12) + longint'($urandom_range(255));
    txn.addr -= txn.addr % (1 << txn.size);
    txn.lock = 0;
    read_queue[source].push_back(txn);
    wait_idle("unmapped read");
    check_error_log("unmapped read");
    if (irq !== 1'b1) fail("irq low after an unmapped read with the interrupt enabled");
    apb_write('h020, 1);
    @(posedge clk);
    check_error_log("decode interrupt cleared");

    // Subordinate SLVERR, kind 2, and DECERR on a write, kind 3
    apb_write('h048, 1);
    target = $urandom_range(Nodes - 1);
    force_resp[target] = RespSlverr;
    txn = make_burst(source, Nodes, 0, mapped_pages[target][0], port_bytes(Cfg.InitWidth[source]),
                     id_map[source][1]);
    read_queue[source].push_back(txn);
    wait_idle("forced SLVERR");
    check_error_log("forced SLVERR");
    apb_write('h048, 1);
    force_resp[target] = RespDecerr;
    txn = make_burst(source, Nodes, 1, mapped_pages[target][1], port_bytes(Cfg.InitWidth[source]),
                     id_map[source][1]);
    write_queue[source].push_back(txn);
    wait_idle("forced DECERR");
    check_error_log("forced DECERR");

    // EXOKAY from the subordinate, kind 5, reaches the manager as OKAY
    apb_write('h048, 3);
    force_resp[target] = RespExokay;
    txn = make_burst(source, Nodes, 1, mapped_pages[target][2], port_bytes(Cfg.InitWidth[source]),
                     id_map[source][2]);
    write_queue[source].push_back(txn);
    wait_idle("forced EXOKAY");
    check_error_log("forced EXOKAY");
    force_resp[target] = -1;

    // Responses with an ID that has nothing outstanding, kind 4, dropped
    apb_write('h048, 3);
    stray_b[target] = 2 * Cfg.RetIdShare - 1;
    gx_model_stray(target, 1);
    repeat (300) @(posedge clk);
    check_error_log("stray B");
    apb_write('h048, 1);
    stray_r[target] = 0;
    gx_model_stray(target, 0);
    repeat (300) @(posedge clk);
    check_error_log("stray R");
    apb_write('h020, 7);
    apb_write('h024, 0);
    check_error_log("interrupts cleared");
  endtask

  // The reorder buffer nearly full of other IDs' data, then a long or wrapping burst (R6)
  task automatic rob_fill_sequence(int node, int fill_beats, int last_kind);
    /*verilator no_inline_task*/
    int port;
    int flit;
    int target;
    int per_read;
    int filled;
    int index;
    gx_txn_t txn;
    port = port_bytes(Cfg.InitWidth[node]);
    flit = Cfg.FlitWidth / 8;
    target = (node + 1) % Nodes;
    rready_hold[node] = 1;
    filled = 0;
    index = 1;
    while (filled < fill_beats) begin
      txn = make_burst(node, Nodes, 0, mapped_pages[target][index % 16], port, id_map[node][index % 4 + 1]);
      txn.burst = BurstIncr;
      txn.size = $clog2(port);
      per_read = port > flit ? port / flit : 1;
      txn.len = (fill_beats - filled) / per_read > 3 ? 3 : (fill_beats - filled) / per_read - 1;
      if (txn.len < 0) break;
      txn.addr = (txn.addr & ~longint'('hFFF));
      filled += (txn.len + 1) * per_read;
      index++;
      read_queue[node].push_back(txn);
    end
    repeat (400) @(posedge clk);

    // The burst issued last
    txn = make_burst(node, Nodes, 0, mapped_pages[target][0], port, id_map[node][0]);
    txn.lock = 0;
    if (last_kind == 0) begin
      // Starts a few beats before the wrap boundary, so the first piece is short
      txn.burst = BurstWrap;
      txn.size = $clog2(port);
      txn.len = 15;
      txn.addr = (txn.addr & ~longint'('hFFF))
                 + longint'($urandom_range(4096 / (16 * port) - 1) * 16 * port)
                 + longint'(16 * port - port * (1 + $urandom_range(3)));
    end else begin
      txn.burst = BurstIncr;
      txn.size = $clog2(port) > 3 ? 3 : $clog2(port);
      txn.len = 4096 / (1 << txn.size) - 1;
      if (txn.len > 255) txn.len = 255;
      txn.addr = txn.addr & ~longint'('hFFF);
    end
    read_queue[node].push_back(txn);
    repeat (300) @(posedge clk);
    rready_hold[node] = 0;
  endtask

  task automatic run_rob_fill();
    /*verilator no_inline_task*/
    int wide[$];
    program_plain_map();
    for (int node = 0; node < Nodes; node++) if (Cfg.InitWidth[node] == 3) wide.push_back(node);
    for (int round = 0; round < rounds; round++) begin
      foreach (wide[i]) begin
        int step;
        int fill;
        step = round * wide.size() + i;
        fill = Cfg.RobSlots - 1 - 3 * (step % 5);
        $display("reorder buffer: node %0d, %0d of %0d slots of other IDs, then a %s burst", wide[i],
                 fill, Cfg.RobSlots, step % 2 == 0 ? "wrapping" : "long");
        rob_fill_sequence(wide[i], fill, step % 2);
        wait_idle($sformatf("reorder buffer round %0d node %0d", round, wide[i]));
      end
    end
  endtask

  // Bulk requests of other IDs pass a critical one that waits for tokens, and a bulk
  // request of the waiting ID is held until it completes
  function automatic gx_txn_t qos_piece(int source, int target, bit write, int beats, int qos,
                                        int id);
    gx_txn_t txn;
    txn = make_burst(source, Nodes, write, mapped_pages[target][source % 16],
                     port_bytes(Cfg.InitWidth[source]), id);
    txn.burst = BurstIncr;
    txn.size = $clog2(Cfg.FlitWidth / 8);
    txn.len = beats - 1;
    txn.addr = txn.addr & ~longint'('hFFF);
    txn.qos = 4'(qos);
    txn.lock = 0;
    return txn;
  endfunction

  task automatic qos_expect_done(string what, bit write, int source, int base, int count,
                                 int cycles);
    /*verilator no_inline_task*/
    int done;
    repeat (cycles) @(posedge clk);
    done = (write ? writes_done[source] : reads_done[source]) - base;
    if (done != count) begin
      fail($sformatf("qos pass, %s: %0d done after %0d cycles, expected %0d", what, done, cycles,
                     count));
    end
  endtask

  task automatic run_qos_pass();
    /*verilator no_inline_task*/
    int source;
    int target;
    int base;
    source = -1;
    for (int node = Nodes - 1; node >= 0; node--) begin
      if (port_bytes(Cfg.InitWidth[node]) == Cfg.FlitWidth / 8) source = node;
    end
    target = (source + 1) % Nodes;
    program_plain_map();
    request_gap_pct = 0;
    $display("qos pass: initiator %0d to target %0d, rate 1/1024 flit per cycle", source, target);

    // A full bucket pays the first 16-beat write (18 flits), so the second one waits
    apb_write('h300 + 8 * source, 8);
    apb_write('h304 + 8 * source, (18 << 16) | 1);
    base = writes_done[source];
    write_queue[source].push_back(qos_piece(source, target, 1, 16, 15, id_map[source][0]));
    qos_expect_done("first critical write", 1, source, base, 1, 1000);
    base = writes_done[source];
    write_queue[source].push_back(qos_piece(source, target, 1, 16, 15, id_map[source][0]));
    for (int index = 1; index <= 4; index++) begin
      write_queue[source].push_back(qos_piece(source, target, 1, 2, 0, id_map[source][index]));
    end
    qos_expect_done("bulk writes behind a waiting critical write", 1, source, base, 4,
                    2000);

    // The waiting ID is now bulk, so its next write and the one behind it are held
    base = writes_done[source];
    write_queue[source].push_back(qos_piece(source, target, 1, 2, 0, id_map[source][0]));
    write_queue[source].push_back(qos_piece(source, target, 1, 2, 0, id_map[source][5]));
    qos_expect_done("writes behind the class lock", 1, source, base, 0, 2000);

    // A zero rate releases the waiting write, and the held ones follow
    apb_write('h304 + 8 * source, 18 << 16);
    qos_expect_done("writes after the release", 1, source, base, 3, 2000);

    // The bucket holds under 7 flits here, so a 16-beat critical read waits, and it holds no
    // reorder buffer slots while it does
    apb_write('h304 + 8 * source, (18 << 16) | 1);
    base = reads_done[source];
    read_queue[source].push_back(qos_piece(source, target, 0, 16, 15, id_map[source][6]));
    for (int index = 7; index <= 10; index++) begin
      read_queue[source].push_back(qos_piece(source, target, 0, 2, 0, id_map[source][index]));
    end
    qos_expect_done("bulk reads behind a waiting critical read", 0, source, base, 4,
                    2000);
    apb_write('h304 + 8 * source, 18 << 16);
    qos_expect_done("reads after the release", 0, source, base, 5, 2000);
  endtask

  // Zero-load AR latency of every initiator and target pair, for a bulk and a critical read (R9)

  typedef struct {
    int worst;
    int worst_source;
    int worst_target;
    int worst_excess;
    int best_excess;
    int misses;
    int first_source;
    int first_target;
  } zero_load_t;

  // One single-beat read alone in the network, from its AR handshake to ARVALID at the target
  task automatic zero_load_read(int source, int target, bit critical, inout zero_load_t figures);
    /*verilator no_inline_task*/
    gx_txn_t txn;
    int hops;
    int limit;
    int count;
    int done;
    int latency;
    longint changed;
    txn = make_burst(source, Nodes, 0, mapped_pages[target][source],
                     port_bytes(Cfg.InitWidth[source]), id_map[source][critical ? 1 : 0]);
    txn.burst = BurstIncr;
    txn.len = 0;
    txn.lock = 0;
    txn.qos = critical ? 12 : 0;
    wait_idle("");

    // The last critical read emptied the bucket by at most 18 flits, which one flit a cycle refills
    if (critical) repeat (18) @(posedge clk);

    count = ar_present_count[target];
    done = reads_done[source];
    changed = gx_model_stat(StatClassChanged);
    read_queue[source].push_back(txn);
    while (!(reads_done[source] > done && ar_present_count[target] > count)) @(posedge clk);
    if (gx_model_stat(StatClassChanged) != changed) begin
      fail($sformatf("zero-load: the %s read from node %0d reached target %0d in the other class",
                     critical ? "critical" : "bulk", source, target));
    end
    latency = int'(ar_present_cycle[target] - ar_handshake_cycle[source]);
    hops = gx_model_hops(source, target);
    limit = 2 * hops + 5;
    if (latency > figures.worst) begin
      figures.worst = latency;
      figures.worst_source = source;
      figures.worst_target = target;
    end
    if (latency - limit > figures.worst_excess) figures.worst_excess = latency - limit;
    if (latency - limit < figures.best_excess) figures.best_excess = latency - limit;
    if (latency > limit) begin
      if (figures.misses == 0) begin
        figures.first_source = source;
        figures.first_target = target;
      end
      figures.misses++;
      if (figures.misses <= 10) begin
        $display("zero-load %s read: node %0d to target %0d over %0d links: %0d cycles, limit %0d",
                 critical ? "critical" : "bulk", source, target, hops, latency, limit);
      end
    end
  endtask

  function automatic void zero_load_report(string kind, int pairs, zero_load_t figures);
    $display("%s: %s reads over %0d pairs, latency minus 2H+5 from %0d to %0d cycles, worst %0d cycles (node %0d to target %0d, %0d links)",
             target_name, kind, pairs, figures.best_excess, figures.worst_excess, figures.worst,
             figures.worst_source, figures.worst_target,
             gx_model_hops(figures.worst_source, figures.worst_target));
  endfunction

  task automatic run_zero_load();
    /*verilator no_inline_task*/
    zero_load_t bulk;
    zero_load_t critical;
    int pairs;
    program_plain_map();
    quiet = 1;
    request_gap_pct = 0;
    rready_pct = 100;
    bready_pct = 100;
    ar_ready_pct = 100;
    latency_min = 1;
    latency_max = 1;
    bulk = '{worst: 0, worst_source: 0, worst_target: 0, worst_excess: -1000, best_excess: 1000,
             misses: 0, first_source: 0, first_target: 0};
    critical = bulk;
    pairs = 0;

    // AxQOS 12 is critical and AxQOS 0 bulk, and a single-beat read costs 3 of the 18 flits
    for (int node = 0; node < Nodes; node++) begin
      apb_write('h300 + 8 * node, 8);
      apb_write('h304 + 8 * node, (18 << 16) | 1024);
    end

    for (int source = 0; source < Nodes; source++) begin
      for (int target = 0; target < Nodes; target++) begin
        zero_load_read(source, target, 0, bulk);
        zero_load_read(source, target, 1, critical);
        pairs++;
      end
    end
    quiet = 0;
    wait_idle("zero-load");
    zero_load_report("bulk", pairs, bulk);
    zero_load_report("critical", pairs, critical);
    if (bulk.misses != 0 || critical.misses != 0) begin
      string text;
      text = $sformatf("zero-load: %0d bulk and %0d critical pairs above 2H+5", bulk.misses,
                       critical.misses);
      if (bulk.misses != 0) begin
        text = {text, $sformatf(", the first bulk one node %0d to target %0d", bulk.first_source,
                                bulk.first_target)};
      end
      if (critical.misses != 0) begin
        text = {text, $sformatf(", the first critical one node %0d to target %0d",
                                critical.first_source, critical.first_target)};
      end
      fail(text);
    end
  endtask

  // Resets under traffic

  task automatic release_at_edge(input int node, input bit target);
    /*verilator no_inline_task*/
    if (target) begin
      @(posedge tgt_clk[node]);
      #0.1;
      tgt_rst_n[node] = 1'b1;
      gx_model_tgt_release(node, now_ps());
    end else begin
      @(posedge init_clk[node]);
      #0.1;
      init_rst_n[node] = 1'b1;
    end
  endtask

  // Waits into a port cycle that ends in a B handshake at the target, or +reset_b_shift port
  // cycles after it, and then up to 0.2 ns short of the cycle's end
  task automatic wait_b_handshake(int target, int shift);
    /*verilator no_inline_task*/
    int searched;
    searched = 0;
    do begin
      @(posedge tgt_clk[target]);
      #0.1;
      searched++;
      if (searched > 20000) begin
        fail($sformatf("target reset: no B handshake at target %0d in 20000 port cycles", target));
      end
    end while (!(tgt_rsp[target].b_valid && tgt_req[target].b_ready && tgt_rst_n[target]));
    repeat (shift) @(posedge tgt_clk[target]);
    if (shift != 0) #0.1;
    #($urandom_range(tgt_period_ps(target) - 300) / 1000.0);
  endtask

  task automatic run_target_resets();
    /*verilator no_inline_task*/
    int reset_node;
    int reset_shift;
    bit reset_on_b;

    // Reset moment and target, and a traffic mix with more FIXED bursts and sparse strobes
    reset_on_b = $test$plusargs("reset_on_b");
    if (!$value$plusargs("reset_node=%d", reset_node)) reset_node = -1;
    if (!$value$plusargs("reset_b_shift=%d", reset_shift)) reset_shift = 0;
    void'($value$plusargs("fixed_pct=%d", fixed_pct));
    void'($value$plusargs("strobe_sparse_pct=%d", strobe_sparse_pct));

    program_random_map();
    for (int round = 0; round < rounds; round++) begin
      int target;
      int source;
      gx_txn_t txn;
      start_random(txns_per_node);
      repeat ($urandom_range(1500, 400)) @(posedge clk);
      target = $urandom_range(Nodes - 1);
      while (mapped_pages[target].size() == 0) target = $urandom_range(Nodes - 1);
      if (reset_node >= 0) target = reset_node;
      if (mapped_pages[target].size() == 0) fail($sformatf("target reset: no page mapped at target %0d", target));

      // Responses held at the initiators while the target goes down
      for (int node = 0; node < Nodes; node++) begin
        rready_hold[node] = percent(50);
        bready_hold[node] = percent(50);
      end
      repeat (20) @(posedge clk);
      if (reset_on_b) wait_b_handshake(target, reset_shift);
      else #($urandom_range(2599) / 1000.0);
      $display("target reset: node %0d at mesh cycle %0d, %0d requests owed there%s", target, mesh_cycle,
               gx_model_owed(target), reset_on_b ? $sformatf(", %0d port cycles after a B handshake cycle began",
                                                             reset_shift) : "");
      tgt_rst_n[target] = 1'b0;
      gx_model_tgt_reset(target, now_ps());
      repeat ($urandom_range(30, 3)) @(posedge tgt_clk[target]);
      for (int node = 0; node < Nodes; node++) begin
        rready_hold[node] = 0;
        bready_hold[node] = 0;
      end

      // An access to the target right after the release
      source = $urandom_range(Nodes - 1);
      txn = make_burst(source, Nodes, 0, mapped_pages[target][0], port_bytes(Cfg.InitWidth[source]),
                       pick_id(source));
      release_at_edge(target, 1);
      read_queue[source].push_front(txn);
      ->kick[source];
      wait_idle($sformatf("target reset round %0d", round));
      check_error_log($sformatf("target reset round %0d", round));
    end
  endtask

  task automatic run_initiator_resets();
    /*verilator no_inline_task*/
    program_random_map();
    for (int round = 0; round < rounds; round++) begin
      int node;
      gx_txn_t txn;
      start_random(txns_per_node);
      repeat ($urandom_range(1500, 400)) @(posedge clk);
      node = $urandom_range(Nodes - 1);

      // Requests held at the targets while the initiator goes down
      for (int target = 0; target < Nodes; target++) ready_hold[target] = percent(50);
      repeat (20) @(posedge clk);
      #($urandom_range(2599) / 1000.0);
      $display("initiator reset: node %0d at mesh cycle %0d with %0d transactions outstanding", node,
               mesh_cycle, gx_model_outstanding(node));
      gx_model_dump(node, 4);
      init_rst_n[node] = 1'b0;
      gx_model_init_reset(node, now_ps());
      random_reads[node] = 0;
      random_writes[node] = 0;
      read_queue[node].delete();
      write_queue[node].delete();
      repeat ($urandom_range(30, 3)) @(posedge init_clk[node]);
      for (int target = 0; target < Nodes; target++) ready_hold[target] = 0;

      // An access presented in the first cycle after the release
      txn = random_txn(node, Nodes, 0, port_bytes(Cfg.InitWidth[node]));
      read_queue[node].push_back(txn);
      random_reads[node] = txns_per_node / 4;
      random_writes[node] = txns_per_node / 4;
      release_at_edge(node, 0);
      wait_idle($sformatf("initiator reset round %0d", round));
      check_error_log($sformatf("initiator reset round %0d", round));
    end
  endtask

  task automatic run_mesh_resets();
    /*verilator no_inline_task*/
    for (int round = 0; round < rounds; round++) begin
      int source;
      int data;
      int expected;
      int mask;
      gx_txn_t txn;
      program_random_map();
      apb_write('h024, 5);
      start_random(txns_per_node);
      repeat ($urandom_range(1500, 400)) @(posedge clk);

      // Valid transfers held on both sides while the mesh goes down
      for (int node = 0; node < Nodes; node++) begin
        ready_hold[node] = percent(50);
        rready_hold[node] = percent(50);
        bready_hold[node] = percent(50);
      end
      repeat (20) @(posedge clk);
      #($urandom_range(2599) / 1000.0);
      $display("mesh reset at mesh cycle %0d", mesh_cycle);
      rst_n = 1'b0;
      mesh_resets++;
      gx_model_mesh_reset(1, now_ps());
      for (int node = 0; node < Nodes; node++) begin
        random_reads[node] = 0;
        random_writes[node] = 0;
      end
      // The mesh logic is cleared just after the second edge of the reset
      begin
        int reset_edges;
        reset_edges = $urandom_range(30, 3);
        for (int edge_count = 1; edge_count <= reset_edges; edge_count++) begin
          @(posedge clk);
          if (edge_count > 2 && (apb_pready !== 1'b0 || irq !== 1'b0)) begin
            late_fail("APB in reset", "apb_pready or irq high in mesh reset");
          end
        end
      end
      for (int node = 0; node < Nodes; node++) begin
        ready_hold[node] = 0;
        rready_hold[node] = 0;
        bready_hold[node] = 0;
      end

      // An AXI access and an APB access in the first cycle after the release
      source = $urandom_range(Nodes - 1);
      txn = random_txn(source, Nodes, 0, port_bytes(Cfg.InitWidth[source]));
      @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      gx_model_mesh_reset(0, now_ps());
      read_queue[source].push_front(txn);
      ->kick[source];
      apb_after_reset = 1;
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = 12'h024;
      apb_pstrb = '0;
      @(posedge clk);
      apb_penable <= 1'b1;
      begin
        int waits;
        waits = 0;
        forever begin
          @(posedge clk);
          if (apb_pready) break;
          waits++;
          if (waits > 64) fail("APB access after the mesh reset never completes");
        end
        data = apb_prdata;
        apb_psel <= 1'b0;
        apb_penable <= 1'b0;
        void'(gx_model_apb_read('h024, expected, mask));
        if (data != expected) fail($sformatf("IRQ_ENABLE after the mesh reset reads 0x%0x, expected 0x%0x", data,
                                             expected));
        $display("APB access in the first cycle after the mesh reset waited %0d cycles", waits);
      end
      apb_after_reset = 0;
      wait_idle($sformatf("mesh reset round %0d", round));
      check_error_log($sformatf("mesh reset round %0d", round));
    end
    program_random_map();
    start_random(txns_per_node / 2);
    wait_idle("after the mesh resets");
  endtask

  // Anchoring and region settings changed under traffic

  // Background regions of eight pages, one per target, and the last region left for the probes
  task automatic program_settings_map();
    /*verilator no_inline_task*/
    int probe;
    page_prefix = longint'($urandom_range(32'hFFFFF)) & 64'hFFFFF;
    clear_pages();
    probe = Cfg.NumRegions - 1;
    for (int k = 0; k < Cfg.NumRegions; k++) begin
      if (k < Nodes && k != probe) begin
        program_region(k, window_page(k, 0), window_page(k, 7), k, 1);
        for (int page = 0; page < 8; page++) mapped_pages[k].push_back(window_page(k, page));
      end else begin
        program_region(k, 0, 0, 0, 0);
      end
    end
    unmapped_pages.push_back(window_page(0, 12));
    unmapped_pages.push_back(window_page(1, 9));
    report_map();
  endtask

  function automatic int new_value(int current, int mask);
    int value;
    do value = $urandom(); while ((value & mask) == current);
    return value;
  endfunction

  // Low five bits unlike every ANCHOR_EN and low byte unlike ANCHOR_TIMEOUT, so that a write
  // landing on any of them shows at the mesh
  function automatic int stray_value();
    int value;
    bit clash;
    do begin
      value = $urandom();
      clash = (value & 'hFF) == int'(expected_timeout);
      for (int node = 0; node < Nodes; node++) clash |= (value & 'h1F) == int'(expected_en[node]);
    end while (clash);
    return value;
  endfunction

  task automatic anchoring_write(int kind);
    /*verilator no_inline_task*/
    int node;
    int offset;
    int data;
    int strb;
    int taken;
    int ignored;
    node = $urandom_range(Nodes - 1);
    offset = kind < 3 ? 'h050 : 'h200 + 4 * node;
    strb = 15;
    case (kind)
      0, 1, 2: data = new_value(int'(expected_timeout), 'hFF);
      3, 4, 5: data = new_value(int'(expected_en[node]), 'h1F);
      6: begin
        // Offsets the build lacks, around the anchoring registers, in turn
        missing_writes++;
        case (missing_writes % 3)
          1: offset = 'h200 + 4 * $urandom_range(63, Nodes);
          2: offset = 'h054;
          default: offset = 'h04C;
        endcase
        data = stray_value();
        strb = $urandom_range(15) | 1;
      end
      default: begin
        // Edge values in turn: a zero timeout, the largest one, and every port off or on
        edge_writes++;
        case (edge_writes % 4)
          1: begin
            offset = 'h050;
            data = expected_timeout == 0 ? 255 : 0;
            strb = 1;
          end
          2: begin
            offset = 'h050;
            data = expected_timeout == 255 ? 0 : 255;
          end
          3: data = expected_en[node] == 0 ? 'h1F : 0;
          default: begin
            data = expected_en[node] == 'h1F ? 0 : 'h1F;
            strb = 1;
          end
        endcase
      end
    endcase
    if (kind == 1 || kind == 4) strb = 1 | 2 * $urandom_range(6);
    if (kind == 2 || kind == 5) strb = 2 * $urandom_range(7);

    taken = settings_taken;
    ignored = settings_ignored;
    apb_write(offset, data, strb);
    if (kind == 6) settings_ignored++;
    $display("anchoring write 0x%03x = 0x%08x, strobes 0x%0x, at mesh cycle %0d: %s", offset, data,
             strb, mesh_cycle, settings_taken > taken ? "due at the mesh in the next cycle"
             : settings_ignored > ignored ? "no effect" : "unexpected");
    if (percent(40)) apb_check(offset);
  endtask

  // Requests from a mesh-clock and an asynchronous initiator where the build has both, presented
  // after the write returned; the scoreboard catches a piece at any other target
  task automatic region_probe(string step, int first_page, int last_page, int target);
    /*verilator no_inline_task*/
    int mesh_nodes[$];
    int async_nodes[$];
    int sources[$];
    int tags[$];
    longint page;
    for (int node = 0; node < Nodes; node++) begin
      if (Cfg.InitAsync[node]) async_nodes.push_back(node);
      else mesh_nodes.push_back(node);
    end
    if (mesh_nodes.size() != 0) sources.push_back(mesh_nodes[$urandom_range(mesh_nodes.size() - 1)]);
    if (async_nodes.size() != 0) sources.push_back(async_nodes[$urandom_range(async_nodes.size() - 1)]);
    foreach (sources[i]) begin
      for (int write = 0; write < 2; write++) begin
        gx_txn_t txn;
        int source;
        source = sources[i];
        page = window_page(Cfg.NumRegions - 1, $urandom_range(last_page, first_page));
        if (gx_model_decode(page << 12) != target) begin
          fail($sformatf("%s: the model decodes page 0x%0x to %0d, the test meant %0d", step, page,
                         gx_model_decode(page << 12), target));
        end
        txn = make_burst(source, Nodes, bit'(write), page, port_bytes(Cfg.InitWidth[source]),
                         pick_id(source));
        txn.lock = 0;
        txn.tag = 200000 + probe_tags;
        probe_tags++;
        tags.push_back(txn.tag);
        if (write) write_queue[source].push_front(txn);
        else read_queue[source].push_front(txn);
      end
    end
    foreach (tags[i]) begin
      while (!(handle_of_tag.exists(tags[i]) && gx_model_txn_done(handle_of_tag[tags[i]]))) begin
        @(posedge clk);
      end
    end
    $display("%s: %0d probes %s", step, tags.size(),
             target < 0 ? "unmapped" : $sformatf("at target %0d", target));
  endtask

  task automatic run_settings();
    /*verilator no_inline_task*/
    int kinds[$];
    int probe;
    int first;
    int second;
    program_settings_map();

    // Every kind of anchoring write once per eight, spread over the traffic
    for (int round = 0; round < rounds; round++) begin
      start_random(txns_per_node);
      repeat (200) @(posedge clk);
      for (int step = 0; step < 16; step++) begin
        if (kinds.size() == 0) begin
          for (int kind = 0; kind < 8; kind++) kinds.push_back(kind);
          kinds.shuffle();
        end
        repeat ($urandom_range(120, 10)) @(posedge clk);
        if (!all_idle()) settings_in_traffic++;
        anchoring_write(kinds.pop_front());
      end
      wait_idle($sformatf("anchoring round %0d", round));
    end
    apb_check('h050);
    for (int node = 0; node < Nodes; node++) apb_check('h200 + 4 * node);

    // Region table rewrites with the background traffic elsewhere
    probe = Cfg.NumRegions - 1;
    first = $urandom_range(Nodes - 1);
    second = (first + $urandom_range(Nodes - 1, 1)) % Nodes;
    start_random(txns_per_node / 2);
    apb_write('h100 + 16 * probe, int'(window_page(probe, 0)));
    apb_write('h104 + 16 * probe, int'(window_page(probe, 3)));
    apb_write('h108 + 16 * probe, 32'h8000_0000 | first);
    region_probe("region enabled", 0, 3, first);
    apb_write('h108 + 16 * probe, 32'h8000_0000 | second);
    region_probe("region retargeted", 0, 3, second);
    apb_write('h104 + 16 * probe, int'(window_page(probe, 1)));
    region_probe("region cut, pages left", 0, 1, second);
    region_probe("region cut, pages dropped", 2, 3, -1);
    apb_write('h108 + 16 * probe, second);
    region_probe("region disabled", 0, 1, -1);
    wait_idle("region rewrites");
    check_error_log("region rewrites");

    $display("anchoring: %0d writes reached the mesh in the cycle after their access, %0d had no effect, %0d were made with traffic in flight; ports compared in %0d cycles",
             settings_taken, settings_ignored, settings_in_traffic, settings_checked);
    if (settings_taken < 8 || settings_ignored < 4 || settings_in_traffic < 8 * rounds) begin
      fail($sformatf("anchoring: too few writes checked (%0d taken, %0d without effect, %0d in traffic)",
                     settings_taken, settings_ignored, settings_in_traffic));
    end
  endtask

`ifdef GX_NO_PROBES
`include "gx_tb_no_probes.svh"
`else
`include "gx_tb_qos.svh"
`include "gx_tb_tokens.svh"
`endif
`include "gx_tb_port.svh"
`ifndef GX_NO_PROBES
`include "gx_tb_perf.svh"
`endif
`include "gx_tb_xstart.svh"
`include "gx_tb_tables.svh"
`include "gx_tb_accept.svh"
`ifndef GX_NO_PROBES
`include "gx_tb_rate.svh"
`endif
`include "gx_tb_registered.svh"
`include "gx_tb_stray.svh"
`include "gx_tb_waiting.svh"
`include "gx_tb_reset_edge.svh"
`include "gx_tb_reset_cut.svh"

  // The mesh reset clears its registers only at the second clock edge after
  // power-on, and they hold the seed's values until then, so the assertions
  // start after that edge
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    #0.1;
    $asserton;
  end

  // Main
  // Every reset is asserted by an edge just after time zero, as at power-on
  initial begin
    rst_n = 1'b1;
    init_rst_n = '1;
    tgt_rst_n = '1;
    #0.5;
    rst_n = 1'b0;
    init_rst_n = '0;
    tgt_rst_n = '0;
  end

  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    apb_after_reset = 0;
    set_defaults();

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("target=%s", target_name)) target_name = test_name;
    if (!$value$plusargs("txns=%d", txns_per_node)) txns_per_node = 40;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("crit=%d", use_crit)) use_crit = 0;
    if (!$value$plusargs("ids=%d", ids_per_node)) ids_per_node = 3;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("stall_limit=%d", stall_limit)) stall_limit = 20000;

    if ($test$plusargs("clock_spread")) draw_port_clocks();
    set_rready_rule();
    gx_model_init(Cfg.MeshX, Cfg.MeshY, Cfg.FlitWidth, Cfg.NumRegions, Cfg.RetIdShare,
                  Cfg.InitAsync == '0 && Cfg.TgtAsync == '0);
    for (int node = 0; node < Nodes; node++) begin
      gx_model_set_port(node, port_bytes(Cfg.InitWidth[node]) * 8,
                        port_bytes(Cfg.TgtWidth[node]) * 8, Cfg.InitAsync[node],
                        Cfg.TgtAsync[node]);
      gx_model_set_periods(MeshPeriodPs, node, init_period_ps(node) * (100 + jitter_pct) / 100,
                           tgt_period_ps(node) * (100 + jitter_pct) / 100);
    end
    $display("gx_noc test %s (%s build, %0dx%0d mesh)", target_name, BuildName, Cfg.MeshX,
             Cfg.MeshY);
    watch_settings = test_name == "settings";
    if (watch_settings) begin
      // A grandchild of this process, so the wait fork of the reset tasks does not wait for it
      fork
        watch_settings_at_mesh();
      join
    end

    four_state = test_name == "four_state";
    power_on_reset();
    if (four_state) check_four_state_start();
    register_sweep();

    case (test_name)
      "random": run_random();
      "split_writes": run_split_writes();
      "same_id": run_same_id();
      "errors": run_errors();
      "rob_fill": run_rob_fill();
      "zero_load": run_zero_load();
      "reset_target": run_target_resets();
      "reset_initiator": run_initiator_resets();
      "reset_mesh": run_mesh_resets();
      "settings": run_settings();
      "qos_pass": run_qos_pass();
      "bound": run_bound();
      "preempt": run_preempt();
      "rate_zero": run_rate_zero();
      "qos_random": run_qos_random();
      "crit_behind_bulk": run_crit_behind_bulk();
      "crit_writes": run_crit_writes();
      "narrow_wrap": run_narrow_wrap();
      "saturation": run_saturation();
      "clock_spread": run_clock_spread();
      "s3_mesh_reset": run_s3_mesh_reset();
      "read_latency": run_read_latency();
      "read_rate": run_read_rate();
      "random_fill": run_random_fill();
      "perf": run_perf();
      "four_state": run_four_state();
      "full_tables": run_full_tables();
      "accept": run_accept();
      "comb": run_comb();
      "zero_exact": run_zero_exact();
      "bypass_hold": run_bypass_hold();
      "b2b_full": run_b2b_full();
      "b_rank": run_b_rank();
      "reset_held": run_reset_held();
      "throughput": run_throughput();
      "stray": run_stray();
      "qos_waiting": run_qos_waiting();
      "crit_back_to_back": run_crit_back_to_back();
      "narrow_hold": run_narrow_hold();
      "reset_edge": run_reset_edge();
      "reset_cut": run_reset_cut();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    // End of test
    wait_idle("end");
    check_error_log("end");
    model_check(gx_model_final_check(), "final check");
    if (gx_model_errors() != 0) fail($sformatf("%0d model errors", gx_model_errors()));
`ifndef GX_NO_PROBES
    if (dut.u_mesh.u_vc_monitor.heads == 0) fail("the VC monitor saw no packet");
`endif
    if (late_failures != 0) begin
      foreach (late_kinds[kind]) $display("first '%s' failure: %s", kind, late_kinds[kind]);
      fail($sformatf("%0d failures of port timing rules", late_failures));
    end
    summary(target_name);
`ifndef GX_NO_PROBES
    $display("%0d heads checked by the VC monitor, %0d made-up and %0d dropped pieces",
             dut.u_mesh.u_vc_monitor.heads, gx_model_stat(StatMadeUp), gx_model_stat(StatDropped));
`endif
    $display("TEST PASSED");
    $finish;
  end

endmodule

  // Four-state start: X at the ports, in the register map and in the design after reset

  import "DPI-C" function int gx_xscan(input string vcd_path, input string waiver_path,
                                       input int limit);

  localparam string XWaiverList = "dv/tests/cases/four_state_waivers.txt";

  bit four_state;
  int x_checks;

  function automatic void x_fail(string text);
    late_fail("four-state", text);
  endfunction

  // Bytes of the port that a strobe marks must be known, and every lane above the port is zero
  function automatic bit w_beat_unknown(gx_axi_w512_t w, int bytes);
    for (int lane = 0; lane < 64; lane++) begin
      if (lane >= bytes) begin
        if (w.strb[lane] !== 1'b0 || w.data[lane*8+:8] !== 8'h00) return 1;
      end else begin
        if ($isunknown(w.strb[lane])) return 1;
        if (w.strb[lane] && $isunknown(w.data[lane*8+:8])) return 1;
      end
    end
    return $isunknown(w.last);
  endfunction

  // Lanes of the port carry unspecified data outside the beat's bytes, so only the lanes above
  // the port are checked, against zero
  function automatic bit r_beat_unknown(gx_axi_r512_t r, int bytes);
    if ($isunknown({r.id, r.resp, r.last})) return 1;
    for (int lane = bytes; lane < 64; lane++) if (r.data[lane*8+:8] !== 8'h00) return 1;
    return 0;
  endfunction

  function automatic void check_init_port_x(int node);
    gx_axi_rsp512_t rsp;
    int bytes;
    rsp = init_rsp[node];
    bytes = port_bytes(Cfg.InitWidth[node]);
    x_checks++;
    if (!init_rst_n[node]) begin
      if ({rsp.aw_ready, rsp.w_ready, rsp.b_valid, rsp.ar_ready, rsp.r_valid} !== 5'b0) begin
        x_fail($sformatf("initiator %0d in reset: READY and VALID are %b, expected all low", node,
                         {rsp.aw_ready, rsp.w_ready, rsp.b_valid, rsp.ar_ready, rsp.r_valid}));
      end
      return;
    end
    if ($isunknown({rsp.aw_ready, rsp.w_ready, rsp.b_valid, rsp.ar_ready, rsp.r_valid})) begin
      x_fail($sformatf("initiator %0d: READY or VALID unknown (aw %b w %b b %b ar %b r %b)", node,
                       rsp.aw_ready, rsp.w_ready, rsp.b_valid, rsp.ar_ready, rsp.r_valid));
    end
    if (rsp.b_valid === 1'b1 && $isunknown({rsp.b.id, rsp.b.resp})) begin
      x_fail($sformatf("initiator %0d: B payload unknown under BVALID (id %h resp %b)", node,
                       rsp.b.id, rsp.b.resp));
    end
    if (rsp.r_valid === 1'b1 && r_beat_unknown(rsp.r, bytes)) begin
      x_fail($sformatf("initiator %0d: R payload unknown or lanes above the port not zero under RVALID (id %h resp %b last %b)",
                       node, rsp.r.id, rsp.r.resp, rsp.r.last));
    end
  endfunction

  function automatic void check_tgt_port_x(int node);
    gx_axi_req512_t req;
    int bytes;
    req = tgt_req[node];
    bytes = port_bytes(Cfg.TgtWidth[node]);
    x_checks++;
    if (!tgt_rst_n[node]) begin
      if ({req.aw_valid, req.w_valid, req.b_ready, req.ar_valid, req.r_ready} !== 5'b0) begin
        x_fail($sformatf("target %0d in reset: VALID and READY are %b, expected all low", node,
                         {req.aw_valid, req.w_valid, req.b_ready, req.ar_valid, req.r_ready}));
      end
      return;
    end
    if ($isunknown({req.aw_valid, req.w_valid, req.b_ready, req.ar_valid, req.r_ready})) begin
      x_fail($sformatf("target %0d: VALID or READY unknown (aw %b w %b b %b ar %b r %b)", node,
                       req.aw_valid, req.w_valid, req.b_ready, req.ar_valid, req.r_ready));
    end
    if (req.aw_valid === 1'b1 && $isunknown(req.aw)) begin
      x_fail($sformatf("target %0d: AW payload unknown under AWVALID (%h)", node, req.aw));
    end
    if (req.ar_valid === 1'b1 && $isunknown(req.ar)) begin
      x_fail($sformatf("target %0d: AR payload unknown under ARVALID (%h)", node, req.ar));
    end
    if (req.w_valid === 1'b1 && w_beat_unknown(req.w, bytes)) begin
      x_fail($sformatf("target %0d: W strobes or strobed data unknown, or lanes above the port not zero, under WVALID",
                       node));
    end
  endfunction

  // The APB outputs are on the mesh clock, low while the mesh is in reset from
  // the second edge of the reset on
  int rst_low_edges;

  function automatic void check_apb_x();
    x_checks++;
    if (!rst_n) begin
      if (rst_low_edges > 2 && {apb_pready, irq} !== 2'b0) begin
        x_fail($sformatf("mesh in reset: apb_pready %b irq %b, expected low", apb_pready, irq));
      end
      return;
    end
    if ($isunknown({apb_pready, apb_pslverr, irq})) begin
      x_fail($sformatf("apb_pready %b apb_pslverr %b irq %b unknown", apb_pready, apb_pslverr, irq));
    end
    if (apb_psel && apb_penable && apb_pready === 1'b1 && $isunknown(apb_prdata)) begin
      x_fail($sformatf("apb_prdata %h unknown in the cycle the access completes", apb_prdata));
    end
  endfunction

  // Every port on its own clock from the first edge after the resets are asserted
  for (genvar n = 0; n < Nodes; n++) begin : g_xwatch
    always @(posedge init_clk[n]) if (four_state && $realtime > 0.5) check_init_port_x(n);
    always @(posedge tgt_clk[n]) if (four_state && $realtime > 0.5) check_tgt_port_x(n);
  end

  always @(posedge clk) begin
    rst_low_edges = rst_n ? 0 : rst_low_edges + 1;
    if (four_state && $realtime > 0.5) check_apb_x();
  end

  // One register read, with the read data kept in four states
  task automatic apb_read_x(int addr);
    /*verilator no_inline_task*/
    int waits;
    int expected;
    int mask;
    int expected_error;
    logic [31:0] data;
    logic slverr;
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= 12'(addr);
    apb_pstrb <= '0;
    @(posedge clk);
    apb_penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_pready === 1'b1) break;
      waits++;
      if (waits > 64) fail($sformatf("four-state: APB read of 0x%03x never completes", addr));
    end
    data = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    expected_error = gx_model_apb_read(addr, expected, mask);
    if ($isunknown(data) || $isunknown(slverr)) begin
      x_fail($sformatf("register 0x%03x reads %h with PSLVERR %b after reset", addr, data, slverr));
    end else if (slverr != expected_error[0] || (data & mask) != (expected & mask)) begin
      fail($sformatf("four-state: register 0x%03x reads 0x%08x with PSLVERR %0b, expected 0x%08x under mask 0x%08x with PSLVERR %0b",
                     addr, data, slverr, expected, mask, expected_error[0]));
    end
  endtask

  task automatic read_register_map_x();
    /*verilator no_inline_task*/
    for (int addr = 'h000; addr <= 'h050; addr += 4) apb_read_x(addr);
    for (int k = 0; k < Cfg.NumRegions; k++) begin
      apb_read_x('h100 + 16 * k);
      apb_read_x('h104 + 16 * k);
      apb_read_x('h108 + 16 * k);
    end
    for (int node = 0; node < Nodes; node++) begin
      apb_read_x('h200 + 4 * node);
      apb_read_x('h300 + 8 * node);
      apb_read_x('h304 + 8 * node);
      apb_read_x('h400 + 8 * node);
      apb_read_x('h404 + 8 * node);
    end
  endtask

`ifdef GX_NO_PROBES
  task automatic scan_design_x(string when);
    $display("four-state: no design scan %s, as a netlist keeps none of the names it waives", when);
  endtask
`else
  // The value dump keeps each AXI struct as one vector, so the waiver list takes the tile's inner
  // structs whole and their VALID and READY bits are checked here by name instead
  logic [Nodes-1:0] inner_handshake_unknown;

  for (genvar n = 0; n < Nodes; n++) begin : g_xinner
    assign inner_handshake_unknown[n] = $isunknown({
      dut.g_tile[n].u_tile.init_axi_req.aw_valid,
      dut.g_tile[n].u_tile.init_axi_req.w_valid,
      dut.g_tile[n].u_tile.init_axi_req.b_ready,
      dut.g_tile[n].u_tile.init_axi_req.ar_valid,
      dut.g_tile[n].u_tile.init_axi_req.r_ready,
      dut.g_tile[n].u_tile.init_axi_rsp.aw_ready,
      dut.g_tile[n].u_tile.init_axi_rsp.w_ready,
      dut.g_tile[n].u_tile.init_axi_rsp.b_valid,
      dut.g_tile[n].u_tile.init_axi_rsp.ar_ready,
      dut.g_tile[n].u_tile.init_axi_rsp.r_valid,
      dut.g_tile[n].u_tile.tgt_axi_req.aw_valid,
      dut.g_tile[n].u_tile.tgt_axi_req.w_valid,
      dut.g_tile[n].u_tile.tgt_axi_req.b_ready,
      dut.g_tile[n].u_tile.tgt_axi_req.ar_valid,
      dut.g_tile[n].u_tile.tgt_axi_req.r_ready,
      dut.g_tile[n].u_tile.tgt_axi_rsp.aw_ready,
      dut.g_tile[n].u_tile.tgt_axi_rsp.w_ready,
      dut.g_tile[n].u_tile.tgt_axi_rsp.b_valid,
      dut.g_tile[n].u_tile.tgt_axi_rsp.ar_ready,
      dut.g_tile[n].u_tile.tgt_axi_rsp.r_valid
    });
  end

  // Value dump of the whole design at one instant, scanned against the waiver list
  task automatic scan_design_x(string when);
    /*verilator no_inline_task*/
    string path;
    int unwaived;
    path = $sformatf("build/tests/%s.vcd", target_name);
    $dumpfile(path);
    $dumpvars(0, dut);
    #0.001;
    $dumpflush;
    $dumpoff;
    $display("four-state: design scanned %s, at mesh cycle %0d", when, mesh_cycle);
    unwaived = gx_xscan(path, XWaiverList, 400);
    if (unwaived < 0) fail("four-state: the value dump or the waiver list could not be read");
    if (unwaived > 0) x_fail($sformatf("%0d signals of the design unknown %s and not waived", unwaived, when));
    x_checks++;
    for (int node = 0; node < Nodes; node++) begin
      if (inner_handshake_unknown[node]) begin
        x_fail($sformatf("tile %0d: a VALID or READY between its converters and network interfaces is unknown %s",
                         node, when));
      end
    end
  endtask

`endif

  // Right after the power-on reset, before any register write
  task automatic check_four_state_start();
    /*verilator no_inline_task*/
    if (!four_state) fail("four-state checks asked for outside the four_state test");
    scan_design_x("after the power-on reset");
    read_register_map_x();
    $display("four-state: register map read after reset");
  endtask

  task automatic run_four_state();
    /*verilator no_inline_task*/
    int failures;
    failures = late_failures;
    txns_per_node = txns_per_node > 0 ? txns_per_node : 16;
    rounds = 1;
    run_random();
    $display("four-state: %0d port samples checked for X, %0d failures", x_checks,
             late_failures - failures);
    if (x_checks == 0) fail("four-state: no port sample was checked");
  endtask

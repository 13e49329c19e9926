// APB access lengths, setup around a reset and error counting at the configuration unit
module gx_cfg_tb
  import gx_pkg::*;
;

  localparam gx_cfg_t Cfg = GxCfgSmall;
  localparam int unsigned NumNodes = gx_num_nodes(Cfg);
  localparam int unsigned NumRegions = Cfg.NumRegions;
  localparam int unsigned WatchdogCycles = 20000;

  // Register map values of the interface specification
  localparam logic [11:0] AddrBuildId = 12'h000;
  localparam logic [11:0] AddrIrqStatus = 12'h020;
  localparam logic [11:0] AddrErrInfo = 12'h030;
  localparam logic [11:0] AddrErrAddrLo = 12'h034;
  localparam logic [11:0] AddrErrCountDecode = 12'h03C;
  localparam logic [11:0] AddrErrCountSub = 12'h040;
  localparam logic [11:0] AddrErrCountProto = 12'h044;
  localparam logic [11:0] AddrErrClear = 12'h048;
  localparam logic [11:0] AddrAnchorTimeout = 12'h050;
  localparam logic [11:0] AddrRegionBase0 = 12'h100;
  localparam logic [11:0] AddrAnchorEn0 = 12'h200;
  localparam logic [11:0] AddrQosThresh1 = 12'h308;
  localparam logic [11:0] AddrUnlisted = 12'h0FC;
  localparam logic [31:0] BuildIdValue = 32'h4758_4E43;
  localparam int unsigned ReadWaits = 2;
  localparam int unsigned WriteWaits = 2;

  logic                                                     clk;
  logic                                                     rst_n;
  logic                                                     psel;
  logic                                                     penable;
  logic                                                     pwrite;
  logic        [                  11:0]                     paddr;
  logic        [                  31:0]                     pwdata;
  logic        [                   3:0]                     pstrb;
  logic        [                  31:0]                     prdata;
  logic                                                     pready;
  logic                                                     pslverr;
  logic                                                     irq;
  gx_region_t  [        NumRegions-1:0]                     regions;
  logic        [          NumNodes-1:0][      NumPorts-1:0] anchor_en;
  logic        [AnchorTimeoutWidth-1:0]                     anchor_timeout;
  logic        [          NumNodes-1:0][               3:0] qos_thresh;
  logic        [          NumNodes-1:0][              10:0] qos_rate;
  logic        [          NumNodes-1:0][               9:0] qos_depth;
  gx_err_t     [        2*NumNodes-1:0]                     err_events;
  logic        [          NumNodes-1:0][               1:0] err_unknown;
  logic        [          NumNodes-1:0]                     lat_valid;
  logic        [          NumNodes-1:0]                     lat_crit;
  logic        [          NumNodes-1:0]                     lat_response;
  logic        [          NumNodes-1:0][     NodeWidth-1:0] lat_source;
  logic        [          NumNodes-1:0][TimestampWidth-1:0] lat_cycles;

  int unsigned                                              errors;
  int unsigned                                              accesses;
  longint                                                   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  assign lat_valid    = '0;
  assign lat_crit     = '0;
  assign lat_response = '0;
  assign lat_source   = '0;
  assign lat_cycles   = '0;

  gx_cfg_regs #(
    .Cfg(Cfg)
  ) u_cfg (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (psel),
    .apb_penable   (penable),
    .apb_pwrite    (pwrite),
    .apb_paddr     (paddr),
    .apb_pwdata    (pwdata),
    .apb_pstrb     (pstrb),
    .apb_prdata    (prdata),
    .apb_pready    (pready),
    .apb_pslverr   (pslverr),
    .irq           (irq),
    .regions       (regions),
    .anchor_en     (anchor_en),
    .anchor_timeout(anchor_timeout),
    .qos_thresh    (qos_thresh),
    .qos_rate      (qos_rate),
    .qos_depth     (qos_depth),
    .err_events    (err_events),
    .err_unknown   (err_unknown),
    .lat_valid     (lat_valid),
    .lat_crit      (lat_crit),
    .lat_response  (lat_response),
    .lat_source    (lat_source),
    .lat_cycles    (lat_cycles)
  );

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // One access. With skip_setup the setup phase is driven in the cycle
  // before the call, so it can be placed inside a reset.
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] data, bit skip_setup,
                            output logic [31:0] rdata, output bit slverr, output int waits);
    if (!skip_setup) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= write;
      paddr   <= addr;
      pwdata  <= data;
      pstrb   <= 4'hF;
      @(posedge clk);
    end
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      if (prdata !== '0 || pslverr !== 1'b0) fail("PRDATA or PSLVERR without PREADY");
      waits++;
      if (waits > 16) begin
        fail($sformatf("access to 0x%03x never completes", addr));
        break;
      end
    end
    rdata  = prdata;
    slverr = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    accesses++;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, int expected_waits,
                             bit skip_setup = 1'b0);
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
    apb_access(1'b0, addr, '0, skip_setup, rdata, slverr, waits);
    if (slverr) fail($sformatf("read 0x%03x: PSLVERR", addr));
    if (rdata !== value)
      fail($sformatf("read 0x%03x: 0x%08x, expected 0x%08x", addr, rdata, value));
    if (waits != expected_waits) begin
      fail($sformatf("read 0x%03x: %0d wait states, expected %0d", addr, waits, expected_waits));
    end
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] value, int expected_waits,
                              bit skip_setup = 1'b0);
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
    apb_access(1'b1, addr, value, skip_setup, rdata, slverr, waits);
    if (slverr) fail($sformatf("write 0x%03x: PSLVERR", addr));
    if (waits != expected_waits) begin
      fail($sformatf("write 0x%03x: %0d wait states, expected %0d", addr, waits, expected_waits));
    end
  endtask

  // A write commits at the end of its second access cycle, so the unit's
  // setting changes in the third, in which PREADY is high, and each node's
  // register holds it from the cycle after the access
  task automatic check_write_timing();
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= AddrAnchorTimeout;
    pwdata  <= 32'h0000_0033;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (anchor_timeout == 8'h33 || pready)
      fail("write: a change or PREADY in the first access cycle");
    @(negedge clk);
    if (anchor_timeout == 8'h33 || pready)
      fail("write: a change or PREADY in the second access cycle");
    @(negedge clk);
    if (anchor_timeout != 8'h33) fail("write: no change in the third access cycle");
    if (!pready) fail("write: PREADY low in the third access cycle");
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    accesses++;
  endtask

  task automatic reset_for(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Error events held for a number of cycles, with the counts they add per
  // cause: decode, subordinate, protocol
  int unsigned expected_counts[3];

  function automatic gx_err_t make_event(gx_err_kind_e kind, int node, bit write, bit crit,
                                         logic [AddrWidth-1:0] addr);
    gx_err_t event_new;
    event_new       = '0;
    event_new.valid = 1'b1;
    event_new.kind  = kind;
    event_new.node  = NodeWidth'(node);
    event_new.write = write;
    event_new.crit  = crit;
    event_new.addr  = addr;
    return event_new;
  endfunction

  function automatic logic [31:0] info_word(gx_err_t event_seen);
    return {
      1'b1, 20'b0, event_seen.kind, 2'b0, event_seen.crit, event_seen.write, 4'(event_seen.node)
    };
  endfunction

  task automatic raise_events(gx_err_t [2*NumNodes-1:0] events, logic [NumNodes-1:0][1:0] unknown,
                              int cycles);
    for (int source = 0; source < 2 * NumNodes; source++) begin
      if (!events[source].valid) continue;
      case (events[source].kind)
        ErrDecode: expected_counts[0] += cycles;
        ErrSlverr, ErrDecerr: expected_counts[1] += cycles;
        default: expected_counts[2] += cycles;
      endcase
    end
    for (int n = 0; n < NumNodes; n++) begin
      expected_counts[2] += cycles * (int'(unknown[n][0]) + int'(unknown[n][1]));
    end
    err_events  <= events;
    err_unknown <= unknown;
    repeat (cycles) @(posedge clk);
    err_events  <= '0;
    err_unknown <= '0;
    repeat (3) @(posedge clk);
  endtask

  function automatic gx_err_t unknown_record(int node, bit write);
    return make_event(ErrUnknownId, node, write, 1'b0, '0);
  endfunction

  task automatic check_record(gx_err_t expected, string label);
    int unsigned errors_before = errors;
    expect_read(AddrErrInfo, info_word(expected), ReadWaits);
    expect_read(AddrErrAddrLo, expected.addr[31:0], ReadWaits);
    if (errors != errors_before) fail($sformatf("first error record after %s", label));
  endtask

  task automatic check_counts(string label);
    int unsigned errors_before = errors;
    expect_read(AddrErrCountDecode, 32'(expected_counts[0]), ReadWaits);
    expect_read(AddrErrCountSub, 32'(expected_counts[1]), ReadWaits);
    expect_read(AddrErrCountProto, 32'(expected_counts[2]), ReadWaits);
    if (errors != errors_before) fail($sformatf("counts after %s", label));
  endtask

  task automatic check_error_log();
    gx_err_t [2*NumNodes-1:0] events;
    logic [NumNodes-1:0][1:0] unknown;
    gx_err_kind_e built_kinds[3] = '{ErrSlverr, ErrDecerr, ErrExokay};

    // Every lane in every cycle: each initiator, and per target a built
    // response, a dropped R and a dropped B
    for (int n = 0; n < NumNodes; n++) begin
      events[n] = make_event(ErrDecode, n, n[0], n[1], AddrWidth'(40'h10_0000_1000 * (n + 1)));
      events[NumNodes+n] =
        make_event(built_kinds[n%3], n, !n[0], n[0], AddrWidth'(40'h20_0000_0040 * (n + 1)));
      unknown[n] = 2'b11;
    end
    raise_events(events, unknown, 10);
    check_counts("ten cycles of events on every lane");
    check_record(events[0], "events on every lane");
    expect_read(AddrIrqStatus, 32'h7, ReadWaits);

    // Targets alone: a dropped R of a lower node goes ahead of a built response
    expect_write(AddrErrClear, 32'h1, WriteWaits);
    events = '0;
    unknown = '0;
    events[NumNodes+2] = make_event(ErrDecerr, 2, 1'b1, 1'b0, 40'h00_1234_5000);
    unknown[1] = 2'b11;
    raise_events(events, unknown, 1);
    check_record(unknown_record(1, 1'b0), "a dropped R and B and a built response");

    // A dropped R goes ahead of a dropped B, and a built response ahead of both
    expect_write(AddrErrClear, 32'h1, WriteWaits);
    events = '0;
    unknown = '0;
    unknown[3] = 2'b10;
    unknown[1] = 2'b11;
    raise_events(events, unknown, 1);
    check_record(unknown_record(1, 1'b0), "dropped responses of two targets");
    expect_write(AddrErrClear, 32'h1, WriteWaits);
    unknown = '0;
    unknown[1] = 2'b10;
    events[NumNodes+1] = make_event(ErrExokay, 1, 1'b0, 1'b1, 40'h00_0000_8000);
    raise_events(events, unknown, 1);
    check_record(events[NumNodes+1], "a built response and a dropped B of one target");
    expect_write(AddrErrClear, 32'h1, WriteWaits);
    events = '0;
    raise_events(events, unknown, 1);
    check_record(unknown_record(1, 1'b1), "a dropped B");
    check_counts("the ordering cases");

    expect_write(AddrErrClear, 32'h3, WriteWaits);
    expected_counts = '{0, 0, 0};
    check_counts("a clear");
  endtask

  logic [31:0] unlisted_rdata;
  bit          slverr_seen;
  int          unlisted_waits;

  initial begin
    errors          = 0;
    accesses        = 0;
    expected_counts = '{0, 0, 0};
    err_events      = '0;
    err_unknown     = '0;
    cycle           = 0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    rst_n           = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Access lengths and values
    expect_read(AddrBuildId, BuildIdValue, ReadWaits);
    expect_read(AddrAnchorTimeout, 32'd16, ReadWaits);
    expect_write(AddrAnchorTimeout, 32'd40, WriteWaits);
    expect_read(AddrAnchorTimeout, 32'd40, ReadWaits);
    expect_write(AddrRegionBase0, 32'h0ABC_DEF1, WriteWaits);
    expect_read(AddrRegionBase0, 32'h0ABC_DEF1, ReadWaits);
    expect_write(AddrQosThresh1, 32'd7, WriteWaits);
    expect_read(AddrQosThresh1, 32'd7, ReadWaits);
    if (qos_thresh[1] != 4'd7) fail("QOS_THRESH(1) not driven");
    if (regions[0].base != 28'hABC_DEF1) fail("REGION_BASE(0) not driven");
    apb_access(1'b0, AddrUnlisted, '0, 1'b0, unlisted_rdata, slverr_seen, unlisted_waits);
    if (!slverr_seen || unlisted_rdata !== '0 || unlisted_waits != ReadWaits) begin
      fail("a read of an unlisted offset gave no PSLVERR, data or another length");
    end
    check_write_timing();

    // Back to back, with no idle cycle between accesses
    for (int i = 0; i < 4; i++) begin
      expect_write(AddrAnchorEn0, 32'(i), WriteWaits);
      expect_read(AddrAnchorEn0, 32'(i), ReadWaits);
    end

    // Setup in the last reset cycle: only the access phase is seen
    for (int length = 1; length <= 3; length++) begin
      rst_n   <= 1'b0;
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= AddrAnchorTimeout;
      pstrb   <= 4'h0;
      repeat (length) @(posedge clk);
      rst_n <= 1'b1;
      expect_read(AddrAnchorTimeout, 32'd16, ReadWaits + 1, 1'b1);
      expect_read(AddrBuildId, BuildIdValue, ReadWaits);
    end

    // A write whose setup is lost in the reset, then one right after
    rst_n   <= 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= AddrAnchorTimeout;
    pwdata  <= 32'd9;
    pstrb   <= 4'hF;
    @(posedge clk);
    rst_n <= 1'b1;
    expect_write(AddrAnchorTimeout, 32'd9, WriteWaits + 1, 1'b1);
    expect_read(AddrAnchorTimeout, 32'd9, ReadWaits);

    // Setup in the first and the second cycle after the release
    for (int gap = 0; gap < 2; gap++) begin
      reset_for(2);
      repeat (gap) @(posedge clk);
      expect_read(AddrAnchorTimeout, 32'd16, ReadWaits);
      expect_write(AddrAnchorTimeout, 32'd21, WriteWaits);
      expect_read(AddrAnchorTimeout, 32'd21, ReadWaits);
    end

    check_error_log();

    repeat (4) @(posedge clk);
    if (accesses < 30) fail($sformatf("only %0d accesses were made", accesses));
    $display("%0d accesses, %0d errors", accesses, errors);
    if (errors != 0) $fatal(1, "gx_cfg_tb failed");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WatchdogCycles);
  end

endmodule

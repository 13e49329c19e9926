// APB access lengths and setup around a reset at the configuration unit
module gx_cfg_tb
  import gx_pkg::*;
;

  localparam gx_cfg_t Cfg = GxCfgSmall;
  localparam int unsigned NumNodes = gx_num_nodes(Cfg);
  localparam int unsigned NumRegions = Cfg.NumRegions;
  localparam int unsigned WatchdogCycles = 20000;

  // Register map values of the interface specification
  localparam logic [11:0] AddrBuildId = 12'h000;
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

  assign err_events   = '0;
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

  logic [31:0] unlisted_rdata;
  bit          slverr_seen;
  int          unlisted_waits;

  initial begin
    errors   = 0;
    accesses = 0;
    cycle    = 0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    paddr    = '0;
    pwdata   = '0;
    pstrb    = '0;
    rst_n    = 1'b0;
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

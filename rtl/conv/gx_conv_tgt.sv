// Width and clock converter of a target port
//
// At a mesh-clock port, AR and AW are the target's output registers. We record
// every AR and AW when the target loads it, against the registered ar_room and
// aw_room that we give it, so the port's READYs only pop the target's buffers.
// We split W beats and join R beats per ID by the network-beat shape of each
// burst, and an asynchronous port takes AR, AW and W into its crossing FIFOs.
// Each side learns of the other's reset through the reset handshake only. The
// port side finishes what was presented when the mesh is reset, and a port
// reset is answered here with SLVERR for everything it left owed.
module gx_conv_tgt
  import gx_pkg::*;
  import gx_conv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter gx_ep_width_e Width = EpWidth128,
  parameter bit Async = 1'b0,
  // The target presents the AR and AW of a port narrower than the flit in
  // port beats. When clear we rewrite them from network beats ourselves.
  parameter bit PortBeats = 1'b1,
  parameter type port_req_t = gx_axi_pkg::gx_axi_req512_t,
  parameter type port_rsp_t = gx_axi_pkg::gx_axi_rsp512_t,
  parameter type axi_req_t = gx_axi_pkg::gx_axi_req128_t,
  parameter type axi_rsp_t = gx_axi_pkg::gx_axi_rsp128_t
) (
  input  logic            ep_clk,
  input  logic            ep_rst_n,
  input  logic            clk,
  input  logic            rst_n,
  output port_req_t       port_req,
  input  port_rsp_t       port_rsp,
  input  axi_req_t        axi_req,
  output axi_rsp_t        axi_rsp,
  // AxSIZE of the network beat of the AR and AW now presented
  input  logic      [2:0] ar_beat_size,
  input  logic      [2:0] aw_beat_size,
  output logic            ar_room,
  output logic            aw_room,
  output logic            ep_in_reset,
  output logic            r_made,
  output logic            b_made,
  // AR and AW as the target loaded them, in network beats. The AR comes from
  // a register a cycle after its load.
  input  logic                   ar_loaded,
  input  gx_axi_pkg::gx_axi_ax_t ar_loaded_ax,
  input  logic                   aw_loaded,
  input  gx_axi_pkg::gx_axi_ax_t aw_loaded_ax,
  // the target has loaded W bursts whose WLAST it has not handed over
  input  logic                   w_owed,
  // The mesh side has just seen the port go down. The target empties its
  // output buffers and rebuilds what their pops had counted.
  output logic                   port_lost
);

  localparam int unsigned PortLog = port_bytes_log(Width);
  localparam int unsigned PortBits = port_bits(Width);
  localparam int unsigned FlitLog = $clog2(Cfg.FlitWidth / 8);
  localparam int unsigned IdWidth = Cfg.AxiIdWidth;
  localparam int unsigned AxWidth = $bits(port_req.aw);
  localparam int unsigned BWidth = $bits(port_rsp.b);
  localparam int unsigned NumPortIds = 2 * Cfg.RetIdShare;
  localparam int unsigned TrackDepth = Cfg.RespStageSlots;
  localparam int unsigned WDepth = (PortLog < FlitLog) ? 16 << (FlitLog - PortLog) : 16;
  localparam int unsigned WLevelWidth = $clog2(WDepth) + 2;
  localparam int unsigned InfoDepth = 4;
  localparam bit Narrow = PortLog < FlitLog;

  typedef struct packed {
    logic [PortBits-1:0]   data;
    logic [PortBits/8-1:0] strb;
    logic                  last;
  } w_t;

  typedef struct packed {
    logic [IdWidth-1:0]  id;
    logic [PortBits-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } r_t;

  localparam int unsigned WWidth = $bits(w_t);
  localparam int unsigned RWidth = $bits(r_t);

  localparam int unsigned FlitBits = $bits(axi_req.w.data);
  localparam int unsigned BundleBits = $bits(port_req.w.data);
  localparam int unsigned BundleIdWidth = $bits(port_req.ar.id);

  localparam bit BundlesMatch = bundles_match(
    FlitBits, Cfg.FlitWidth, BundleBits, BundleIdWidth, PortBits, IdWidth
  );

  if (!BundlesMatch) begin : g_bundle_check
    $error("bundle widths do not match the build");
  end

  // Port side, on the port clock
  logic               ep_aw_valid;
  logic [AxWidth-1:0] ep_aw;
  logic               ep_w_valid;
  w_t                 ep_w;
  logic               ep_ar_valid;
  logic [AxWidth-1:0] ep_ar;
  logic               ep_r_ready;
  r_t                 ep_r;
  logic               ep_b_ready;

  assign ep_r = '{
      id: port_rsp.r.id,
      data: port_rsp.r.data[PortBits-1:0],
      resp: port_rsp.r.resp,
      last: port_rsp.r.last
    };

  // The raw port reset also gates the handshake outputs, so they are low from
  // the moment the reset is asserted whatever state the registers are in
  always_comb begin
    port_req                        = '0;
    port_req.aw                     = ep_aw;
    port_req.aw_valid               = ep_aw_valid && ep_rst_n;
    port_req.w.data[PortBits-1:0]   = ep_w.data;
    port_req.w.strb[PortBits/8-1:0] = ep_w.strb;
    port_req.w.last                 = ep_w.last;
    port_req.w_valid                = ep_w_valid && ep_rst_n;
    port_req.b_ready                = ep_b_ready && ep_rst_n;
    port_req.ar                     = ep_ar;
    port_req.ar_valid               = ep_ar_valid && ep_rst_n;
    port_req.r_ready                = ep_r_ready && ep_rst_n;
  end

  // Mesh side at the port width
  logic                   mesh_open;
  logic                   port_up;
  logic                   rsp_clear;
  logic                   open;
  logic                   m_aw_valid;
  logic                   m_aw_ready;
  logic [    AxWidth-1:0] m_aw;
  logic                   m_w_valid;
  logic                   m_w_ready;
  w_t                     m_w;
  logic                   m_ar_valid;
  logic                   m_ar_ready;
  logic [    AxWidth-1:0] m_ar;
  logic                   m_r_valid;
  logic                   m_r_full;
  logic                   m_r_ready;
  r_t                     m_r;
  logic                   m_b_valid;
  logic                   m_b_full;
  logic                   m_b_ready;
  logic [     BWidth-1:0] m_b;
  logic                   aw_sink_ready;
  logic                   w_sink_ready;
  logic                   ar_sink_ready;
  logic                   r_flush;

  // Port side before the mesh-reset handling, on the port clock
  logic                   port_clk;
  logic                   ep_rst;
  logic                   mesh_down;
  logic                   u_aw_valid;
  logic                   u_aw_ready;
  logic [    AxWidth-1:0] u_aw;
  logic                   u_w_valid;
  logic                   u_w_ready;
  w_t                     u_w;
  logic [WLevelWidth-1:0] u_w_level;
  logic                   u_ar_valid;
  logic                   u_ar_ready;
  logic [    AxWidth-1:0] u_ar;
  logic                   u_r_valid;
  logic                   u_r_ready;
  logic                   u_b_valid;
  logic                   u_b_ready;

  // Requests are answered from their load, so whatever the target presents
  // while the port is not open is taken and dropped, and the answers make up
  // its responses. The target gets no room once the port is back and until
  // the answers are done, because answering new requests too could keep the
  // answers going as long as requests keep coming. W beats are dropped only
  // for a W burst already owed.
  logic                   w_drop;
  logic                   w_owed_any;

  assign m_aw_ready  = aw_sink_ready || !open;
  assign m_w_ready   = (w_sink_ready && open) || w_drop;
  assign m_ar_ready  = ar_sink_ready || !open;
  assign ep_in_reset = !open;
  assign w_owed_any  = w_owed;

  if (Async) begin : g_async
    logic ep_live;
    logic ep_open;

    // The W crossing holds a whole packet, so a burst can wait for enough of
    // it to go out back to back at a port clock up to twice the mesh clock.
    // At most 32 writes are outstanding at the subordinate, so 32 B entries
    // keep BREADY high at any port clock. R can arrive faster than the mesh
    // side takes it only above the mesh clock, and 16 entries cover twice the
    // pointer round trip of about eight cycles.
    gx_conv_cross #(
      .ReqToMesh(1'b0),
      .AxWidth  (AxWidth),
      .WWidth   (WWidth),
      .RWidth   (RWidth),
      .BWidth   (BWidth),
      .RspDepth (16),
      .WDepth   (WDepth),
      .BDepth   (32)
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
      .in_aw_valid (m_aw_valid),
      .in_aw_ready (aw_sink_ready),
      .in_aw       (m_aw),
      .in_w_valid  (m_w_valid),
      .in_w_ready  (w_sink_ready),
      .in_w        (m_w),
      .in_ar_valid (m_ar_valid),
      .in_ar_ready (ar_sink_ready),
      .in_ar       (m_ar),
      .out_aw_valid(u_aw_valid),
      .out_aw_ready(u_aw_ready),
      .out_aw      (u_aw),
      .out_w_valid (u_w_valid),
      .out_w_ready (u_w_ready),
      .out_w       (u_w),
      .out_w_level (u_w_level),
      .out_ar_valid(u_ar_valid),
      .out_ar_ready(u_ar_ready),
      .out_ar      (u_ar),
      .in_r_valid  (u_r_valid),
      .in_r_ready  (u_r_ready),
      .in_r        (ep_r),
      .in_b_valid  (u_b_valid),
      .in_b_ready  (u_b_ready),
      .in_b        (port_rsp.b),
      .out_r_valid (m_r_valid),
      .out_r_ready (m_r_ready),
      .out_r       (m_r),
      .out_b_valid (m_b_valid),
      .out_b_ready (m_b_ready),
      .out_b       (m_b)
    );

    // R bursts are forgotten once every beat received before a port reset is
    // through the converter. Reads recorded while the port is not open are
    // dropped, so their bursts go too. The crossing FIFOs take the pops on the
    // mesh clock, so nothing here is torn by a port reset.
    assign r_flush   = !open && rsp_clear;
    assign ep_rst    = ep_live;
    assign mesh_down = !ep_open;
    assign port_clk  = ep_clk;
    assign port_lost = 1'b0;
    assign m_r_full  = m_r_valid;
    assign m_b_full  = m_b_valid;
  end else begin : g_same_clock
    logic ep_live;
    logic ep_open;
    logic       gate_open;
    logic [1:0] gate_open_q;
    logic unused_ep_mesh_up;
    logic unused_mesh_up;
    logic unused_ep_clk;

    // The asynchronous port's handshake with both clocks on clk. The mesh side
    // sees a port reset at the second or third edge after it, through
    // registers only.
    gx_conv_gate u_gate (
      .ep_clk    (clk),
      .ep_rst_n  (ep_rst_n),
      .clk       (clk),
      .rst_n     (rst_n),
      .ep_live   (ep_live),
      .ep_open   (ep_open),
      .ep_mesh_up(unused_ep_mesh_up),
      .mesh_up   (unused_mesh_up),
      .mesh_open (gate_open)
    );

    // A port reset can tear the pops of the target's buffers in the cycle in
    // which it asserts. They are rebuilt when the mesh side sees the port go.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) gate_open_q <= '0;
      else gate_open_q <= {gate_open_q[0], gate_open};
    end

    assign port_lost = gate_open_q[0] && !gate_open;

    // After a port reset the port side opens two cycles after the mesh side,
    // when the echo of its up flag is back, and it would drop what it is shown
    // before then. So the mesh side counts the port as up only once the gate
    // has been open for two cycles.
    assign port_up   = gate_open && &gate_open_q;

`ifndef SYNTHESIS
    // verilog_format: off
    // The mesh side sees the port go only while the port side is still closed
    lost_while_closed : assert property (@(posedge clk) disable iff (!rst_n)
        port_lost |-> !ep_open);

    // Nothing that the mesh side shows the port side is dropped there
    up_when_port_open : assert property (@(posedge clk) disable iff (!rst_n)
        port_up && ep_live |-> ep_open);
    // verilog_format: on
`endif

    // A beat enters a stage only while up is high, and the stage drops it
    // again when live shows that the port reset fell before the next falling
    // edge. Both come from one flop, so the cut and the decision to drop see
    // the reset at the same time.
    logic reset_up;
    logic reset_live;

    gx_live_sample u_live (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_rst_n(ep_rst_n),
      .up        (reset_up),
      .live      (reset_live)
    );

    gx_conv_tgt_stage #(
      .RWidth(RWidth),
      .BWidth(BWidth)
    ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .live       (reset_live),
      .port_up    (port_up),
      .mesh_open  (mesh_open),
      .rsp_clear  (rsp_clear),
      .in_r_valid (u_r_valid && reset_up),
      .in_r_ready (u_r_ready),
      .in_r       (ep_r),
      .in_b_valid (u_b_valid && reset_up),
      .in_b_ready (u_b_ready),
      .in_b       (port_rsp.b),
      .out_r_valid(m_r_valid),
      .out_r_full (m_r_full),
      .out_r_ready(m_r_ready),
      .out_r      (m_r),
      .out_b_valid(m_b_valid),
      .out_b_full (m_b_full),
      .out_b_ready(m_b_ready),
      .out_b      (m_b)
    );

    assign unused_ep_clk = ep_clk;
    assign port_clk      = clk;

    // The port side below keeps the outputs low in reset
    assign r_flush       = !open && rsp_clear;
    assign ep_rst        = ep_live;
    assign mesh_down     = !ep_open;
    assign u_aw_valid    = m_aw_valid;
    assign u_aw          = m_aw;
    assign aw_sink_ready = u_aw_ready;
    assign u_w_valid     = m_w_valid;
    assign u_w           = m_w;
    assign u_w_level     = '0;
    assign w_sink_ready  = u_w_ready;
    assign u_ar_valid    = m_ar_valid;
    assign u_ar          = m_ar;
    assign ar_sink_ready = u_ar_ready;
  end

  // Port side through a mesh reset
  typedef type (port_req.aw) port_ax_t;

  port_ax_t       aw_fields;
  logic     [7:0] aw_len;
  logic           unused_aw_fields;

  assign aw_fields        = port_ax_t'(u_aw);
  assign aw_len           = aw_fields.len;
  assign unused_aw_fields = ^aw_fields;

  // A W burst at an asynchronous port waits for half of it plus five beats
  // in the crossing (or all of a shorter one) before it starts
  gx_conv_tgt_owe #(
    .AxWidth     (AxWidth),
    .DataWidth   (PortBits),
    .Capture     (!Async),
    .LevelWidth  (WLevelWidth),
    .WStartMargin(Async ? 5 : 0)
  ) u_owe (
    .clk        (port_clk),
    .rst_n      (ep_rst),
    .mesh_down  (mesh_down),
    .up_aw_valid(u_aw_valid),
    .up_aw_ready(u_aw_ready),
    .up_aw      (u_aw),
    .up_aw_len  (aw_len),
    .up_w_valid (u_w_valid),
    .up_w_ready (u_w_ready),
    .up_w_data  (u_w.data),
    .up_w_strb  (u_w.strb),
    .up_w_last  (u_w.last),
    .up_w_level (u_w_level),
    .up_ar_valid(u_ar_valid),
    .up_ar_ready(u_ar_ready),
    .up_ar      (u_ar),
    .up_r_valid (u_r_valid),
    .up_r_ready (u_r_ready),
    .up_b_valid (u_b_valid),
    .up_b_ready (u_b_ready),
    .aw_valid   (ep_aw_valid),
    .aw_ready   (port_rsp.aw_ready),
    .aw         (ep_aw),
    .w_valid    (ep_w_valid),
    .w_ready    (port_rsp.w_ready),
    .w_data     (ep_w.data),
    .w_strb     (ep_w.strb),
    .w_last     (ep_w.last),
    .ar_valid   (ep_ar_valid),
    .ar_ready   (port_rsp.ar_ready),
    .ar         (ep_ar),
    .r_valid    (port_rsp.r_valid),
    .r_ready    (ep_r_ready),
    .r_last     (port_rsp.r.last),
    .b_valid    (port_rsp.b_valid),
    .b_ready    (ep_b_ready)
  );

  // Burst shapes in network beats for the walkers and in port beats for the port
  typedef type (axi_req.aw) ax_t;

  ax_t  net_ar;
  ax_t  net_aw;
  logic aw_pack;
  logic unused_net;

  assign unused_net = ^{net_ar, net_aw, aw_pack};

  gx_conv_tgt_shape #(
    .PortLog  (PortLog),
    .FlitLog  (FlitLog),
    .Async    (Async),
    .PortBeats(PortBeats),
    .ax_t     (ax_t)
  ) u_shape (
    .ar          (axi_req.ar),
    .aw          (axi_req.aw),
    .ar_beat_size(ar_beat_size),
    .aw_beat_size(aw_beat_size),
    .net_ar      (net_ar),
    .net_aw      (net_aw),
    .port_ar     (m_ar),
    .port_aw     (m_aw),
    .aw_pack     (aw_pack)
  );

  // Handshakes with the target. ARREADY and AWREADY only pop the target's
  // buffers. Each AR and AW is recorded at its load, with its W walk queued
  // and its W beats owed from then on, since the target shows W beats only
  // behind their AW.
  ax_t  load_ar;
  ax_t  load_aw;
  ax_t  unused_load_port_ar;
  ax_t  unused_load_port_aw;
  logic load_pack;
  logic nif_aw_ready;
  logic nif_w_ready;
  logic nif_ar_ready;
  logic rd_push;
  logic wr_push;
  logic wr_stage_room;

  gx_conv_tgt_shape #(
    .PortLog  (PortLog),
    .FlitLog  (FlitLog),
    .Async    (Async),
    .PortBeats(1'b0),
    .ax_t     (ax_t)
  ) u_load_shape (
    .ar          (ax_t'(ar_loaded_ax)),
    .aw          (ax_t'(aw_loaded_ax)),
    .ar_beat_size(3'd0),
    .aw_beat_size(3'd0),
    .net_ar      (load_ar),
    .net_aw      (load_aw),
    .port_ar     (unused_load_port_ar),
    .port_aw     (unused_load_port_aw),
    .aw_pack     (load_pack)
  );

  logic unused_load;
  assign unused_load  = ^{load_ar, load_aw};

  assign m_ar_valid   = axi_req.ar_valid && open;
  assign nif_ar_ready = m_ar_ready;
  assign m_aw_valid   = axi_req.aw_valid && open;
  assign nif_aw_ready = m_aw_ready;
  assign rd_push      = ar_loaded;
  assign wr_push      = aw_loaded;

  // Width conversion on the mesh clock
  logic                     nif_r_valid;
  logic                     nif_r_full;
  logic [      IdWidth-1:0] nif_r_id;
  logic [Cfg.FlitWidth-1:0] nif_r_data;
  logic [              1:0] nif_r_resp;
  logic                     nif_r_last;

  // Made-up responses of a port reset
  logic                     made_r_valid;
  logic [      IdWidth-1:0] made_r_id;
  logic                     made_r_last;
  logic                     made_b_valid;
  logic [      IdWidth-1:0] made_b_id;
  logic [Cfg.FlitWidth-1:0] made_r_data;
  logic [              1:0] made_r_resp;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = nif_aw_ready;
    axi_rsp.w_ready  = nif_w_ready;
    axi_rsp.ar_ready = nif_ar_ready;
    axi_rsp.b_valid  = m_b_valid || made_b_valid;
    axi_rsp.b        = m_b;
    axi_rsp.r_valid  = nif_r_valid || made_r_valid;
    axi_rsp.r.id     = nif_r_id;
    axi_rsp.r.data   = nif_r_data;
    axi_rsp.r.resp   = nif_r_resp;
    axi_rsp.r.last   = nif_r_last;
    if (!m_b_full) begin
      axi_rsp.b.id   = made_b_id;
      axi_rsp.b.resp = RespSlverr;
    end
    if (!nif_r_full) begin
      axi_rsp.r.id   = made_r_id;
      axi_rsp.r.data = made_r_data;
      axi_rsp.r.resp = made_r_resp;
      axi_rsp.r.last = made_r_last;
    end
  end

  // The target logs and counts subordinate errors, never these
  assign r_made    = !nif_r_full;
  assign b_made    = !m_b_full;

  assign m_b_ready = axi_req.b_ready;

  if (PortLog == FlitLog) begin : g_flit_width
    logic unused_flush;
    logic w_owned;

    assign unused_flush  = ^{r_flush, load_pack, port_lost, unused_load_port_ar,
                             unused_load_port_aw};

    // A W beat goes only behind its AW's load, so that a port reset drops
    // only beats of recorded AWs
    assign wr_stage_room = 1'b1;
    assign w_owned       = w_owed_any;
    assign m_w_valid     = axi_req.w_valid && open && w_owned;
    assign m_w           = '{data: axi_req.w.data, strb: axi_req.w.strb, last: axi_req.w.last};
    assign m_r_ready     = axi_req.r_ready;

    assign nif_w_ready   = w_drop || (m_w_ready && w_owned);
    assign nif_r_valid   = m_r_valid;
    assign nif_r_full    = m_r_full;
    assign nif_r_id      = m_r.id;
    assign nif_r_data    = m_r.data;
    assign nif_r_resp    = m_r.resp;
    assign nif_r_last    = m_r.last;
    assign made_r_data   = '0;
    assign made_r_resp   = RespSlverr;
  end else begin : g_convert
    assign nif_r_full = nif_r_valid;

    logic info_ready;
    logic track_ready;
    logic unused_w_last;
    logic conv_w_valid;
    logic conv_w_ready;
    logic conv_flush;
    w_t   conv_w;

    // The W converter's output is popped by the port at a wide mesh-clock
    // port, so it is emptied when the port is lost as well
    assign conv_flush    = w_drop || port_lost;
    assign unused_w_last = ^{axi_req.w.last, w_owed_any, unused_load_port_ar,
                             unused_load_port_aw};

    gx_conv_wconv #(
      .InBytesLog (FlitLog),
      .OutBytesLog(PortLog),
      .Depth      (InfoDepth)
    ) u_wconv (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (conv_flush),
      .info_valid(wr_push),
      .info_ready(info_ready),
      .info_addr (load_aw.addr[11:0]),
      .info_len  (load_aw.len),
      .info_size (load_aw.size),
      .info_burst(load_aw.burst),
      .info_pack (load_pack),
      .in_valid  (axi_req.w_valid),
      .in_ready  (nif_w_ready),
      .in_data   (axi_req.w.data),
      .in_strb   (axi_req.w.strb),
      .out_valid (conv_w_valid),
      .out_ready (conv_w_ready),
      .out_data  (conv_w.data),
      .out_strb  (conv_w.strb),
      .out_last  (conv_w.last)
    );

    // Walks queued, so that the target's AW room is a register
    logic [$clog2(InfoDepth+1)-1:0] info_used_q;
    logic [$clog2(InfoDepth+1)-1:0] info_used_next;

    assign info_used_next = conv_flush ? '0 : info_used_q + ($clog2(
      InfoDepth + 1
    ))'(wr_push) - ($clog2(
      InfoDepth + 1
    ))'(conv_w_valid && conv_w_ready && conv_w.last);
    assign wr_stage_room = info_used_q < ($clog2(InfoDepth + 1))'(InfoDepth - 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) info_used_q <= '0;
      else info_used_q <= info_used_next;
    end

    // The split beats of a narrow mesh-clock port leave from a register. Its
    // beats belong to bursts cut by a port reset whenever the port is not
    // open, so it is emptied then.
    if (!Async && Narrow) begin : g_w_reg
      w_t   [1:0] w_reg_q;
      logic [1:0] w_count_q;
      logic       w_reg_push;
      logic       w_reg_pop;

      assign conv_w_ready = w_count_q != 2'd2;
      assign w_reg_push   = conv_w_valid && conv_w_ready;
      assign w_reg_pop    = m_w_valid && m_w_ready;
      assign m_w_valid    = w_count_q != '0 && open;
      assign m_w          = w_reg_q[0];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) w_count_q <= '0;
        else if (!open) w_count_q <= '0;
        else w_count_q <= w_count_q + 2'(w_reg_push) - 2'(w_reg_pop);
      end

      always_ff @(posedge clk) begin
        if (w_reg_pop) w_reg_q[0] <= w_reg_q[1];
        if (w_reg_push) begin
          if (w_count_q == 2'd0 || (w_count_q == 2'd1 && w_reg_pop)) w_reg_q[0] <= conv_w;
          else w_reg_q[1] <= conv_w;
        end
      end

`ifndef SYNTHESIS
      // verilog_format: off
      w_reg_in_range : assert property (@(posedge clk) disable iff (!rst_n)
          w_count_q <= 2'd2);
      // verilog_format: on
`endif
    end else begin : g_w_direct
      assign m_w_valid    = conv_w_valid;
      assign m_w          = conv_w;
      assign conv_w_ready = m_w_ready;
    end

    gx_conv_rconv #(
      .InBytesLog (PortLog),
      .OutBytesLog(FlitLog),
      .KeyWidth   (IdWidth),
      .NumSlots   (NumPortIds),
      .Cam        (1'b0),
      .Depth      (TrackDepth),
      .PerSlot    (1'b1),
      .Cut        (1'b1),
      .WalkEach   (1'b1),
      .LookStage  (1'b0),
      .Pack       (1'b0)
    ) u_rconv (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (r_flush),
      .burst_valid(rd_push),
      .burst_ready(track_ready),
      .burst_key  (load_ar.id),
      .burst_addr (load_ar.addr[11:0]),
      .burst_len  (load_ar.len),
      .burst_size (load_ar.size),
      .burst_type (load_ar.burst),
      .burst_pack (1'b0),
      .in_valid   (m_r_valid),
      .in_ready   (m_r_ready),
      .in_id      (m_r.id),
      .in_data    (m_r.data),
      .in_resp    (m_r.resp),
      .in_last    (m_r.last),
      .out_valid  (nif_r_valid),
      .out_ready  (axi_req.r_ready),
      .out_id     (nif_r_id),
      .out_data   (nif_r_data),
      .out_resp   (nif_r_resp),
      .out_last   (nif_r_last),
      .cut_key    (made_r_id),
      .cut_take   (made_r_valid && axi_req.r_ready)
    );

    // A network beat cut by a port reset keeps the port beats received before
    // it, which the read converter shows while it presents nothing
    assign made_r_data = nif_r_data;
    assign made_r_resp = nif_r_resp;

`ifndef SYNTHESIS
    // verilog_format: off
    // The read converter's queues are as deep as the answer queues, which
    // pop no earlier
    burst_has_track : assert property (@(posedge clk) disable iff (!rst_n)
        rd_push |-> track_ready);

    load_queues_walk : assert property (@(posedge clk) disable iff (!rst_n)
        wr_push |-> info_ready);

    walks_counted : assert property (@(posedge clk) disable iff (!rst_n)
        info_ready == (info_used_q < ($clog2(InfoDepth + 1))'(InfoDepth)));
    // verilog_format: on
`endif
  end

  // Answers for a port reset. Both classes share these queues, so they are
  // as deep as the target's own limits. Every read loaded holds at least one
  // response staging slot, and every write loaded holds one of the target's 16
  // write trackers of its class. A shallower queue lets bulk requests fill it
  // and then hold back a critical load. The registered AW room falls with one
  // entry still free, so the write queue has one entry more than the 32 writes
  // the target can have out.
  gx_conv_tgt_answer #(
    .IdWidth   (IdWidth),
    .NumPortIds(NumPortIds),
    .RdDepth   (TrackDepth),
    .WrDepth   (2 * 16 + 1)
  ) u_answer (
    .clk           (clk),
    .rst_n         (rst_n),
    .mesh_open     (mesh_open),
    .port_up       (port_up),
    .rsp_clear     (rsp_clear),
    .open          (open),
    .rd_push       (rd_push),
    .rd_push_id    (load_ar.id),
    .rd_push_len   (load_ar.len),
    .wr_push       (wr_push),
    .wr_push_id    (load_aw.id),
    .wr_push_len   (load_aw.len),
    .wr_stage_room (wr_stage_room),
    .ar_room       (ar_room),
    .aw_room       (aw_room),
    .w_take        (axi_req.w_valid && nif_w_ready),
    .w_last        (axi_req.w.last),
    .port_lost     (port_lost),
    .w_drop        (w_drop),
    .w_owed_any    (w_owed_any),
    .r_valid       (axi_rsp.r_valid),
    .r_ready       (axi_req.r_ready),
    .r_id          (axi_rsp.r.id),
    .r_last        (axi_rsp.r.last),
    .b_valid       (axi_rsp.b_valid),
    .b_ready       (axi_req.b_ready),
    .b_id          (axi_rsp.b.id),
    .real_r_valid  (nif_r_full),
    .staged_r_valid(m_r_full),
    .real_b_valid  (m_b_full),
    .made_r_valid  (made_r_valid),
    .made_r_id     (made_r_id),
    .made_r_last   (made_r_last),
    .made_b_valid  (made_b_valid),
    .made_b_id     (made_b_id)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  // Nothing enters the W path while the port is closed
  w_quiet_when_closed : assert property (@(posedge clk) disable iff (!rst_n)
      !open |-> !m_w_valid);

  // Port side, on the port clock
  port_aw_held : assert property (@(posedge port_clk) disable iff (!ep_rst)
      port_req.aw_valid && !port_rsp.aw_ready |=> port_req.aw_valid && $stable(port_req.aw));

  port_w_held : assert property (@(posedge port_clk) disable iff (!ep_rst)
      port_req.w_valid && !port_rsp.w_ready |=> port_req.w_valid && $stable(port_req.w));

  port_ar_held : assert property (@(posedge port_clk) disable iff (!ep_rst)
      port_req.ar_valid && !port_rsp.ar_ready |=> port_req.ar_valid && $stable(port_req.ar));

  // From the second edge of a reset, so that a start with the reset already
  // low (no falling edge) is not flagged
  port_quiet_in_reset : assert property (@(posedge port_clk)
      !ep_rst ##1 !ep_rst |-> !port_req.aw_valid && !port_req.w_valid && !port_req.ar_valid &&
                    !port_req.r_ready && !port_req.b_ready);

  // Interface side
  nif_r_held : assert property (@(posedge clk) disable iff (!rst_n)
      axi_rsp.r_valid && !axi_req.r_ready |=>
      axi_rsp.r_valid && $stable(axi_rsp.r));

  nif_b_held : assert property (@(posedge clk) disable iff (!rst_n)
      axi_rsp.b_valid && !axi_req.b_ready |=>
      axi_rsp.b_valid && $stable(axi_rsp.b));

  // READY to the target is a handshake enable: a take is either the port
  // side taking the request or a drop while the port is not open
  ar_take_is_push : assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.ar_valid && axi_rsp.ar_ready |-> (m_ar_valid && m_ar_ready) || !open);

  aw_take_is_push : assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.aw_valid && axi_rsp.aw_ready |-> (m_aw_valid && m_aw_ready) || !open);


  // A request is never offered twice, and an offered one stays until taken
  aw_offer_held : assert property (@(posedge clk) disable iff (!rst_n)
      m_aw_valid && !m_aw_ready |=> m_aw_valid || !open);

  // The network form rebuilt from the port form gives back the target's
  // piece, checked wherever the port form is made here
  if (Narrow && !PortBeats) begin : g_rebuild_check
    ax_t  rebuilt_ar;
    ax_t  rebuilt_aw;
    ax_t  unused_port_ar;
    ax_t  unused_port_aw;
    logic unused_pack;

    gx_conv_tgt_shape #(
      .PortLog  (PortLog),
      .FlitLog  (FlitLog),
      .Async    (Async),
      .PortBeats(1'b1),
      .ax_t     (ax_t)
    ) u_rebuild (
      .ar          (ax_t'(m_ar)),
      .aw          (ax_t'(m_aw)),
      .ar_beat_size(axi_req.ar.size),
      .aw_beat_size(axi_req.aw.size),
      .net_ar      (rebuilt_ar),
      .net_aw      (rebuilt_aw),
      .port_ar     (unused_port_ar),
      .port_aw     (unused_port_aw),
      .aw_pack     (unused_pack)
    );

    ar_rebuilt : assert property (@(posedge clk) disable iff (!rst_n)
        axi_req.ar_valid |-> rebuilt_ar == axi_req.ar);

    aw_rebuilt : assert property (@(posedge clk) disable iff (!rst_n)
        axi_req.aw_valid |-> rebuilt_aw == axi_req.aw);
  end

  // At a mesh-clock port in port beats the port's AR and AW are the
  // target's registers
  if (!Async && (PortBeats || !Narrow)) begin : g_wires_check
    ar_straight : assert property (@(posedge clk) disable iff (!rst_n)
        u_ar === AxWidth'(axi_req.ar));
  end
  // verilog_format: on
`endif

endmodule

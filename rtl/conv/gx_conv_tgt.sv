// Width and clock converter of a target port
//
// Requests from the target interface are converted to the port width on the
// mesh clock and cross to the subordinate's clock through one asynchronous FIFO
// per channel (wires on a mesh-clock port). A network beat wider than the port
// is cut into port beats, so AR and AW get the port's AxSIZE and a longer
// AxLEN, computed without a register. At a 512-bit port a modifiable INCR
// piece of flit-width beats is packed into port beats. R beats are picked out
// of or gathered into flit-width beats by the address state of their ID,
// since the subordinate may interleave IDs. On the port side we finish what was
// presented when the mesh is reset and drop what the subordinate still owes.
// Every request taken from the target is tracked per ID on the mesh side, so
// that a port reset can be answered here with SLVERR for all it left owed.
module gx_conv_tgt
  import gx_pkg::*;
  import gx_conv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter gx_ep_width_e Width = EpWidth128,
  parameter bit Async = 1'b0,
  parameter type port_req_t = gx_axi_pkg::gx_axi_req512_t,
  parameter type port_rsp_t = gx_axi_pkg::gx_axi_rsp512_t,
  parameter type axi_req_t = gx_axi_pkg::gx_axi_req128_t,
  parameter type axi_rsp_t = gx_axi_pkg::gx_axi_rsp128_t
) (
  input  logic      ep_clk,
  input  logic      ep_rst_n,
  input  logic      clk,
  input  logic      rst_n,
  output port_req_t port_req,
  input  port_rsp_t port_rsp,
  input  axi_req_t  axi_req,
  output axi_rsp_t  axi_rsp,
  output logic      ep_in_reset,
  output logic      r_made,
  output logic      b_made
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
  logic                   m_r_ready;
  r_t                     m_r;
  logic                   m_b_valid;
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

  // Requests for a port that is in reset are taken and dropped, and the
  // answer block below makes up their responses. Once the port is back, new
  // AR and AW wait until the old responses are out and the answers are done,
  // because answering them too could keep the answers going as long as
  // requests keep coming. W beats are dropped only for a W burst already
  // owed, since the target may present the W of an AW that is still waiting.
  logic                   w_drop;

  assign m_aw_ready  = (aw_sink_ready && open) || !port_up;
  assign m_w_ready   = (w_sink_ready && open) || w_drop;
  assign m_ar_ready  = (ar_sink_ready && open) || !port_up;
  assign ep_in_reset = !open;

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
    // through the converter
    assign r_flush   = !mesh_open && rsp_clear;
    assign ep_rst    = ep_live;
    assign mesh_down = !ep_open;
    assign port_clk  = ep_clk;
  end else begin : g_same_clock
    logic ep_live;
    logic b_stale;
    logic r_stale;

    gx_rst_sync #(
      .Stages(2)
    ) u_ep_rst (
      .clk       (clk),
      .rst_n     (ep_rst_n),
      .sync_rst_n(ep_live)
    );

    logic unused_ep_clk;
    assign unused_ep_clk = ep_clk;
    assign port_clk      = clk;

    // The port side below keeps the outputs low in reset
    assign mesh_open     = ep_live && !b_stale && !r_stale;
    assign port_up       = ep_live;
    assign rsp_clear     = !r_stale && !b_stale;
    assign r_flush       = !mesh_open && rsp_clear;
    assign ep_rst        = ep_live;
    assign mesh_down     = !rst_n;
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

    // B and R beats are taken into two-entry stages first, because the
    // return-ID lookups of the target and of the read converter do not fit
    // behind the port's input delay. Responses received before a port reset
    // are still handed over, so the port counts as in reset until both stages
    // are empty.
    logic       b_push;
    logic       b_pop;
    logic       b_stage_full;
    logic [1:0] b_stage_count;
    logic [1:0] b_stage_next;
    logic       b_stale_q;
    logic       r_push;
    logic       r_pop;
    logic       r_stage_full;
    logic [1:0] r_stage_count;
    logic [1:0] r_stage_next;
    logic       r_stale_q;

    assign b_push = u_b_valid && u_b_ready;
    assign b_pop  = m_b_valid && m_b_ready;
    assign r_push = u_r_valid && u_r_ready;
    assign r_pop  = m_r_valid && m_r_ready;

    gx_fifo #(
      .Depth(2),
      .Width(BWidth)
    ) u_b_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (b_push),
      .push_data(port_rsp.b),
      .pop      (b_pop),
      .valid    (m_b_valid),
      .front    (m_b),
      .full     (b_stage_full),
      .count    (b_stage_count)
    );

    gx_fifo #(
      .Depth(2),
      .Width(RWidth)
    ) u_r_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (r_push),
      .push_data(ep_r),
      .pop      (r_pop),
      .valid    (m_r_valid),
      .front    (m_r),
      .full     (r_stage_full),
      .count    (r_stage_count)
    );

    assign u_b_ready    = !b_stage_full;
    assign u_r_ready    = !r_stage_full;
    assign b_stage_next = b_stage_count + 2'(b_push) - 2'(b_pop);
    assign r_stage_next = r_stage_count + 2'(r_push) - 2'(r_pop);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_stale_q <= 1'b0;
        r_stale_q <= 1'b0;
      end else begin
        b_stale_q <= b_stage_next != '0 && (b_stale_q || !ep_live);
        r_stale_q <= r_stage_next != '0 && (r_stale_q || !ep_live);
      end
    end

    assign b_stale = b_stale_q || (!ep_live && m_b_valid);
    assign r_stale = r_stale_q || (!ep_live && m_r_valid);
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

  // Width conversion on the mesh clock
  logic                     nif_aw_ready;
  logic                     nif_w_ready;
  logic                     nif_ar_ready;
  logic                     nif_r_valid;
  logic [      IdWidth-1:0] nif_r_id;
  logic [Cfg.FlitWidth-1:0] nif_r_data;
  logic [              1:0] nif_r_resp;
  logic                     nif_r_last;

  // Made-up responses of a port reset
  logic                     rd_room;
  logic                     wr_room;
  logic                     made_r_valid;
  logic [      IdWidth-1:0] made_r_id;
  logic                     made_r_last;
  logic                     made_b_valid;
  logic [      IdWidth-1:0] made_b_id;
  logic [Cfg.FlitWidth-1:0] made_r_data;
  logic [              1:0] made_r_resp;
  logic                     wr_push;
  logic                     w_commit;
  logic [              7:0] w_owed_q;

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
    if (!m_b_valid) begin
      axi_rsp.b.id   = made_b_id;
      axi_rsp.b.resp = RespSlverr;
    end
    if (!nif_r_valid) begin
      axi_rsp.r.id   = made_r_id;
      axi_rsp.r.data = made_r_data;
      axi_rsp.r.resp = made_r_resp;
      axi_rsp.r.last = made_r_last;
    end
  end

  // The target logs and counts subordinate errors, never these
  assign r_made = !nif_r_valid;
  assign b_made = !m_b_valid;

  assign m_b_ready = axi_req.b_ready;

  if (PortLog == FlitLog) begin : g_flit_width
    logic unused_flush;
    assign unused_flush = r_flush;

    // A W beat goes only behind its AW, so that the count of owed bursts
    // never runs below zero and a port reset drops only beats of taken AWs
    logic w_owned;

    assign w_owned      = w_owed_q != '0 || wr_push;
    assign w_commit     = wr_push;
    assign m_aw_valid   = axi_req.aw_valid && wr_room && open;
    assign m_aw         = axi_req.aw;
    assign m_w_valid    = axi_req.w_valid && open && w_owned;
    assign m_w          = '{data: axi_req.w.data, strb: axi_req.w.strb, last: axi_req.w.last};
    assign m_ar_valid   = axi_req.ar_valid && rd_room && open;
    assign m_ar         = axi_req.ar;
    assign m_r_ready    = axi_req.r_ready;

    assign nif_aw_ready = m_aw_ready && wr_room;
    assign nif_w_ready  = w_drop || (m_w_ready && w_owned);
    assign nif_ar_ready = m_ar_ready && rd_room;
    assign nif_r_valid  = m_r_valid;
    assign nif_r_id     = m_r.id;
    assign nif_r_data   = m_r.data;
    assign nif_r_resp   = m_r.resp;
    assign nif_r_last   = m_r.last;
    assign made_r_data  = '0;
    assign made_r_resp  = RespSlverr;
  end else begin : g_convert
    logic aw_pushed_q;
    logic info_ready;
    logic aw_room;
    logic track_ready;
    logic unused_w_last;
    logic aw_pack;

    // A network beat wider than the port becomes several port beats, and a
    // packed write piece at a wider port takes port beats. Only an
    // asynchronous port packs, because its W crossing can collect a packed
    // burst to send back to back. Reads are never packed here, since the
    // target takes one flit a cycle and RREADY must stay high.
    typedef type (axi_req.aw) ax_t;

    function automatic logic packs(logic modifiable, logic [1:0] burst, logic [2:0] size);
      return Async && PortLog > FlitLog && modifiable && burst == BurstIncr && size == 3'(FlitLog);
    endfunction

    // verilator lint_off UNUSEDSIGNAL
    function automatic ax_t to_port(ax_t ax, logic pack);
      ax_t                   result;
      logic           [ 2:0] port_size;
      logic           [11:0] beats;
      logic           [11:0] lead;
      gx_conv_shape_t        shape;
      result    = ax;
      port_size = 3'(PortLog);
      beats     = (12'(ax.len) + 1'b1) << (ax.size - port_size);
      lead      = (ax.addr[11:0] & ((12'd1 << ax.size) - 1'b1)) >> port_size;
      shape     = pack_shape(ax.addr[11:0], ax.len, ax.size, ax.burst, pack, PortLog);
      if (ax.size > port_size && ax.burst != BurstFixed) begin
        result.len  = 8'(beats - lead - 1'b1);
        result.size = port_size;
      end else if (shape.pack) begin
        result.len  = shape.len;
        result.size = shape.size;
      end
      return result;
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    assign aw_pack       = packs(axi_req.aw.cache[1], axi_req.aw.burst, axi_req.aw.size);

    // AW goes out with its W walk queued, which the port never waits for
    assign aw_room       = aw_pushed_q || info_ready;
    assign m_aw_valid    = axi_req.aw_valid && aw_room && wr_room && open;
    assign m_aw          = to_port(axi_req.aw, aw_pack);
    assign m_ar_valid    = axi_req.ar_valid && track_ready && rd_room && open;
    assign m_ar          = to_port(axi_req.ar, 1'b0);
    assign unused_w_last = axi_req.w.last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) aw_pushed_q <= 1'b0;
      else aw_pushed_q <= m_aw_valid && !m_aw_ready;
    end

    // The W beats of a burst are owed from the cycle its walk is queued,
    // which can be well before its AW is taken, because the W walk does not
    // wait for the AW crossing. An AW dropped in a port reset before it was
    // queued owes its beats from its handshake.
    logic info_push;

    assign info_push = m_aw_valid && !aw_pushed_q && info_ready;
    assign w_commit = info_push || (wr_push && !aw_pushed_q && !info_push);

    assign nif_aw_ready = wr_room && ((m_aw_ready && aw_room) || !port_up);
    assign nif_ar_ready = rd_room && ((m_ar_ready && track_ready) || !port_up);

    gx_conv_wconv #(
      .InBytesLog (FlitLog),
      .OutBytesLog(PortLog),
      .Depth      (4)
    ) u_wconv (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (w_drop),
      .info_valid(m_aw_valid && !aw_pushed_q),
      .info_ready(info_ready),
      .info_addr (axi_req.aw.addr[11:0]),
      .info_len  (axi_req.aw.len),
      .info_size (axi_req.aw.size),
      .info_burst(axi_req.aw.burst),
      .info_pack (aw_pack),
      .in_valid  (axi_req.w_valid),
      .in_ready  (nif_w_ready),
      .in_data   (axi_req.w.data),
      .in_strb   (axi_req.w.strb),
      .out_valid (m_w_valid),
      .out_ready (m_w_ready),
      .out_data  (m_w.data),
      .out_strb  (m_w.strb),
      .out_last  (m_w.last)
    );

    gx_conv_rconv #(
      .InBytesLog (PortLog),
      .OutBytesLog(FlitLog),
      .KeyWidth   (IdWidth),
      .NumSlots   (NumPortIds),
      .Cam        (1'b0),
      .Depth      (TrackDepth),
      .PerSlot    (1'b1),
      .Cut        (1'b1),
      .WalkEach   (1'b1)
    ) u_rconv (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (r_flush),
      .burst_valid(m_ar_valid && m_ar_ready && open),
      .burst_ready(track_ready),
      .burst_key  (axi_req.ar.id),
      .burst_addr (axi_req.ar.addr[11:0]),
      .burst_len  (axi_req.ar.len),
      .burst_size (axi_req.ar.size),
      .burst_type (axi_req.ar.burst),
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
  end

  // Answers for a port reset. Every AR and AW the target hands over is queued
  // under its ID until its last R beat or its B. While the port is down, and
  // afterwards until nothing is owed, requests are taken and dropped and each
  // queue is answered from its head with SLVERR, zero data on R. A made-up B
  // waits until the target has sent every W beat it owes.
  // Both classes share these pools, so they are as deep as the target's own
  // limits. Every read outstanding holds at least one response staging slot,
  // and the target keeps 16 write trackers per class. A shallower pool lets
  // bulk requests fill it and then hold a presented bulk AR or AW, with the
  // critical ones waiting behind it.
  localparam int unsigned RdDepth = TrackDepth;
  localparam int unsigned WrDepth = 2 * 16;
  localparam int unsigned SlotWidth = $clog2(NumPortIds);

  logic                 answer_q;
  logic                 rd_push;
  logic                 rd_take;
  logic                 wr_take;
  logic [  IdWidth-1:0] rd_look_id;
  logic [  IdWidth-1:0] wr_look_id;
  logic                 rd_hit;
  logic                 wr_hit;
  logic [SlotWidth-1:0] rd_slot;
  logic [SlotWidth-1:0] wr_slot;
  logic                 wr_info;
  logic [          7:0] rd_left;
  logic                 rd_first_valid;
  logic [  IdWidth-1:0] rd_first_id;
  logic                 wr_first_valid;
  logic [  IdWidth-1:0] wr_first_id;
  logic                 made_r_shown_q;
  logic [  IdWidth-1:0] made_r_id_q;
  logic                 made_b_shown_q;
  logic [  IdWidth-1:0] made_b_id_q;
  logic                 unused_track;

  assign open    = mesh_open && !answer_q;
  assign rd_push = axi_req.ar_valid && nif_ar_ready;
  assign wr_push = axi_req.aw_valid && nif_aw_ready;
  assign rd_take = axi_rsp.r_valid && axi_req.r_ready;
  assign wr_take = axi_rsp.b_valid && axi_req.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_q <= 1'b0;
    else if (!mesh_open) answer_q <= 1'b1;
    else if (!rd_first_valid && !wr_first_valid && w_owed_q == '0 && !rd_push && !wr_push)
      answer_q <= 1'b0;
  end

  // W bursts the target still owes, from the commit of the AW to WLAST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_owed_q <= '0;
    else w_owed_q <= w_owed_q + 8'(w_commit) - 8'(axi_req.w_valid && nif_w_ready && axi_req.w.last);
  end

  assign w_drop = !open && w_owed_q != '0;

  // Reads by ID, with the beats left in the head burst
  logic [NumPortIds-1:0][7:0] rd_heads;
  logic [NumPortIds-1:0]      wr_heads;

  assign rd_look_id = axi_rsp.r.id;

  gx_conv_track #(
    .KeyWidth (IdWidth),
    .NumSlots (NumPortIds),
    .Cam      (1'b0),
    .Depth    (RdDepth),
    .InfoWidth(8)
  ) u_rd_track (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (1'b0),
    .push_valid (rd_push),
    .push_ready (rd_room),
    .push_key   (axi_req.ar.id),
    .push_info  (axi_req.ar.len),
    .look_key   (rd_look_id),
    .look_hit   (rd_hit),
    .look_slot  (rd_slot),
    .look_info  (rd_left),
    .head_info  (rd_heads),
    .update     (rd_take),
    .pop        (rd_take && axi_rsp.r.last),
    .update_info(rd_left - 1'b1),
    .first_valid(rd_first_valid),
    .first_key  (rd_first_id)
  );

  // Writes by ID
  assign wr_look_id = axi_rsp.b.id;

  gx_conv_track #(
    .KeyWidth (IdWidth),
    .NumSlots (NumPortIds),
    .Cam      (1'b0),
    .Depth    (WrDepth),
    .InfoWidth(1)
  ) u_wr_track (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (1'b0),
    .push_valid (wr_push),
    .push_ready (wr_room),
    .push_key   (axi_req.aw.id),
    .push_info  (1'b0),
    .look_key   (wr_look_id),
    .look_hit   (wr_hit),
    .look_slot  (wr_slot),
    .look_info  (wr_info),
    .head_info  (wr_heads),
    .update     (1'b0),
    .pop        (wr_take),
    .update_info(1'b0),
    .first_valid(wr_first_valid),
    .first_key  (wr_first_id)
  );

  assign unused_track = ^{rd_hit, wr_hit, rd_slot, wr_slot, wr_info, rd_heads, wr_heads};

  // Made-up beats, held until taken. Real responses come only from before the
  // reset, so once they are all out nothing real shows up until the answers
  // end.
  assign made_r_valid = answer_q && !nif_r_valid && !m_r_valid &&
      (made_r_shown_q || (rsp_clear && rd_first_valid));
  assign made_r_id = made_r_shown_q ? made_r_id_q : rd_first_id;
  assign made_r_last = rd_left == '0;
  assign made_b_valid = answer_q && !m_b_valid &&
      (made_b_shown_q || (rsp_clear && wr_first_valid && w_owed_q == '0));
  assign made_b_id = made_b_shown_q ? made_b_id_q : wr_first_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_r_shown_q <= 1'b0;
      made_b_shown_q <= 1'b0;
    end else begin
      made_r_shown_q <= made_r_valid && !axi_req.r_ready;
      made_b_shown_q <= made_b_valid && !axi_req.b_ready;
    end
  end

  always_ff @(posedge clk) begin
    made_r_id_q <= made_r_id;
    made_b_id_q <= made_b_id;
  end

`ifndef SYNTHESIS
  // Beats owed to each AW committed to the W path, in AW order. A port
  // reset must neither lose nor add a W beat here, since beats of dropped
  // bursts are taken and dropped too.
  localparam int unsigned CheckDepth = 64;

  logic [CheckDepth-1:0][8:0] w_check_beats_q;
  logic [$clog2(CheckDepth):0] w_check_count_q;
  logic [$clog2(CheckDepth)-1:0] w_check_head_q;
  logic w_take;
  logic w_check_any;
  logic [8:0] w_check_left;

  assign w_take = axi_req.w_valid && nif_w_ready;
  assign w_check_any = w_check_count_q != '0 || w_commit;
  assign w_check_left = (w_check_count_q != '0) ? w_check_beats_q[w_check_head_q] :
      9'(axi_req.aw.len) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_check_count_q <= '0;
      w_check_head_q  <= '0;
    end else begin
      automatic logic [$clog2(CheckDepth)-1:0] tail;
      automatic logic [  $clog2(CheckDepth):0] count;
      count = w_check_count_q;
      tail  = w_check_head_q + ($clog2(CheckDepth))'(count);
      if (w_commit) begin
        w_check_beats_q[tail] <= 9'(axi_req.aw.len) + 1'b1;
        count = count + 1'b1;
      end
      if (w_take && w_check_any) begin
        if (axi_req.w.last) begin
          w_check_head_q <= w_check_head_q + 1'b1;
          count = count - 1'b1;
        end else if (w_check_count_q != '0) begin
          w_check_beats_q[w_check_head_q] <= w_check_left - 1'b1;
        end else begin
          w_check_beats_q[tail] <= w_check_left - 1'b1;
        end
      end
      w_check_count_q <= count;
    end
  end

  // verilog_format: off
  w_beat_has_aw : assert property (@(posedge clk) disable iff (!rst_n)
      w_take |-> w_check_any);

  w_last_in_count : assert property (@(posedge clk) disable iff (!rst_n)
      w_take && w_check_any |-> axi_req.w.last == (w_check_left == 9'd1));

  w_check_room : assert property (@(posedge clk) disable iff (!rst_n)
      w_check_count_q < ($clog2(CheckDepth) + 1)'(CheckDepth));

  // Nothing enters the W crossing while the port is closed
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

  made_r_owed : assert property (@(posedge clk) disable iff (!rst_n)
      made_r_valid |-> rd_hit);

  made_b_owed : assert property (@(posedge clk) disable iff (!rst_n)
      made_b_valid |-> wr_hit);

  // Sized to the target's own limits
  rd_track_room : assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.ar_valid |-> rd_room);

  wr_track_room : assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.aw_valid |-> wr_room);
  // verilog_format: on
`endif

endmodule

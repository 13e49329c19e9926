// Width and clock converter of an initiator port
//
// The manager's channels cross to the mesh clock through one asynchronous FIFO
// each (wires on a mesh-clock port), and the width is converted on the mesh
// side: W beats are placed on or cut into the flit width by the AW address, and
// R beats are picked out of or gathered from flit-width beats by the address
// of their burst. AR and AW pass without a register. A modifiable burst from a
// port narrower than the flit is packed into flit-width beats, so AR and AW
// then carry the packed fields, and otherwise the manager's, since the
// initiator splits wide beats itself. On the port side a tracker of
// everything handed over completes it with SLVERR when the mesh is reset.
module gx_conv_init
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
  input  port_req_t port_req,
  output port_rsp_t port_rsp,
  output axi_req_t  axi_req,
  input  axi_rsp_t  axi_rsp,
  output logic      ep_in_reset,
  input  logic      ep_hold
);

  localparam int unsigned PortLog = port_bytes_log(Width);
  localparam int unsigned PortBits = port_bits(Width);
  localparam int unsigned FlitLog = $clog2(Cfg.FlitWidth / 8);
  localparam int unsigned IdWidth = Cfg.AxiIdWidth;
  localparam int unsigned AxWidth = $bits(port_req.aw);
  localparam int unsigned BWidth = $bits(port_rsp.b);
  localparam int unsigned TrackDepth = Cfg.ReadTags;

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
  w_t                ep_w;
  logic              ep_aw_ready;
  logic              ep_w_ready;
  logic              ep_ar_ready;
  logic              ep_r_valid;
  r_t                ep_r;
  logic              ep_b_valid;
  logic [BWidth-1:0] ep_b;

  assign ep_w = '{
          data: port_req.w.data[PortBits-1:0],
          strb: port_req.w.strb[PortBits/8-1:0],
          last: port_req.w.last
      };

  // The raw port reset also gates the handshake outputs, so they are low from
  // the moment the reset is asserted whatever state the registers are in
  always_comb begin
    port_rsp                      = '0;
    port_rsp.aw_ready             = ep_aw_ready && ep_rst_n;
    port_rsp.w_ready              = ep_w_ready && ep_rst_n;
    port_rsp.ar_ready             = ep_ar_ready && ep_rst_n;
    port_rsp.b_valid              = ep_b_valid && ep_rst_n;
    port_rsp.b                    = ep_b;
    port_rsp.r_valid              = ep_r_valid && ep_rst_n;
    port_rsp.r.id                 = ep_r.id;
    port_rsp.r.data[PortBits-1:0] = ep_r.data;
    port_rsp.r.resp               = ep_r.resp;
    port_rsp.r.last               = ep_r.last;
  end

  // Mesh side at the port width
  logic               mesh_open;
  logic               m_aw_valid;
  logic               m_aw_ready;
  logic [AxWidth-1:0] m_aw;
  logic               m_w_valid;
  logic               m_w_ready;
  w_t                 m_w;
  logic               m_ar_valid;
  logic               m_ar_ready;
  logic [AxWidth-1:0] m_ar;
  logic               m_r_valid;
  logic               m_r_ready;
  r_t                 m_r;
  logic               m_b_valid;
  logic               m_b_ready;
  logic [ BWidth-1:0] m_b;
  logic               r_sink_ready;
  logic               b_sink_ready;
  logic               req_drop;

  // Port side before the mesh-reset handling, on the port clock
  logic               port_clk;
  logic               ep_rst;
  logic               mesh_down;
  logic               u_aw_valid;
  logic               u_aw_ready;
  logic               u_w_valid;
  logic               u_w_ready;
  logic               u_ar_valid;
  logic               u_ar_ready;
  logic               u_r_valid;
  logic               u_r_ready;
  r_t                 u_r;
  logic               u_b_valid;
  logic               u_b_ready;
  logic [ BWidth-1:0] u_b;
  logic [IdWidth-1:0] b_id;
  logic [        1:0] b_resp;

  // Responses for a port that is in reset are taken and dropped
  assign m_r_ready   = r_sink_ready || !mesh_open;
  assign m_b_ready   = b_sink_ready || !mesh_open;
  assign ep_in_reset = !mesh_open;

  if (Async) begin : g_async
    logic       ep_live;
    logic       ep_open;
    logic [4:0] w_level;
    logic       unused_w_level;

    assign unused_w_level = ^w_level;

    // The initiator takes nothing until its transactions from before a port
    // reset have finished, and the crossing must not take new requests at the
    // port before that either. The hold is up before the gate can reopen,
    // because it rises one cycle after the mesh side sees the port go down.
    logic port_hold;
    logic cross_aw_ready;
    logic cross_ar_ready;

    gx_sync #(
      .Stages(2),
      .Width (1)
    ) u_hold_sync (
      .clk  (ep_clk),
      .rst_n(ep_live),
      .d    (ep_hold),
      .q    (port_hold)
    );

    assign u_aw_ready = cross_aw_ready && !port_hold;
    assign u_ar_ready = cross_ar_ready && !port_hold;

    // The port's own reset state is only needed at a target port
    logic port_up;
    logic rsp_clear;
    logic unused_port_state;
    assign unused_port_state = ^{port_up, rsp_clear};

    gx_conv_cross #(
      .ReqToMesh(1'b1),
      .AxWidth  (AxWidth),
      .WWidth   (WWidth),
      .RWidth   (RWidth),
      .BWidth   (BWidth)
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
      .in_aw_valid (u_aw_valid && !port_hold),
      .in_aw_ready (cross_aw_ready),
      .in_aw       (port_req.aw),
      .in_w_valid  (u_w_valid),
      .in_w_ready  (u_w_ready),
      .in_w        (ep_w),
      .in_ar_valid (u_ar_valid && !port_hold),
      .in_ar_ready (cross_ar_ready),
      .in_ar       (port_req.ar),
      .out_aw_valid(m_aw_valid),
      .out_aw_ready(m_aw_ready),
      .out_aw      (m_aw),
      .out_w_valid (m_w_valid),
      .out_w_ready (m_w_ready),
      .out_w       (m_w),
      .out_w_level (w_level),
      .out_ar_valid(m_ar_valid),
      .out_ar_ready(m_ar_ready),
      .out_ar      (m_ar),
      .in_r_valid  (m_r_valid),
      .in_r_ready  (r_sink_ready),
      .in_r        (m_r),
      .in_b_valid  (m_b_valid),
      .in_b_ready  (b_sink_ready),
      .in_b        (m_b),
      .out_r_valid (u_r_valid),
      .out_r_ready (u_r_ready),
      .out_r       (u_r),
      .out_b_valid (u_b_valid),
      .out_b_ready (u_b_ready),
      .out_b       (u_b)
    );

    assign req_drop   = !mesh_open;
    assign port_clk  = ep_clk;
    assign ep_rst    = ep_live;
    assign mesh_down = !ep_open;
  end else begin : g_same_clock
    logic ep_live;

    gx_rst_sync #(
      .Stages(2)
    ) u_ep_rst (
      .clk       (clk),
      .rst_n     (ep_rst_n),
      .sync_rst_n(ep_live)
    );

    // The initiator's own hold reaches the port through its ready outputs
    logic unused_ep_clk;
    logic unused_hold;
    assign unused_ep_clk = ep_clk;
    assign unused_hold   = ep_hold;

    // The port side below keeps the outputs low in reset
    assign port_clk      = clk;
    assign ep_rst        = ep_live;
    assign mesh_down     = !rst_n;
    assign mesh_open     = ep_live;
    assign req_drop      = !ep_live;
    assign m_aw_valid    = u_aw_valid && ep_live;
    assign m_aw          = port_req.aw;
    assign u_aw_ready    = m_aw_ready && ep_live;
    assign m_w_valid     = u_w_valid && ep_live;
    assign m_w           = ep_w;
    assign u_w_ready     = m_w_ready && ep_live;
    assign m_ar_valid    = u_ar_valid && ep_live;
    assign m_ar          = port_req.ar;
    assign u_ar_ready    = m_ar_ready && ep_live;
    assign u_r_valid     = m_r_valid;
    assign u_r           = m_r;
    assign r_sink_ready  = u_r_ready;
    assign u_b_valid     = m_b_valid;
    assign u_b           = m_b;
    assign b_sink_ready  = u_b_ready;
  end

  // Port side through a mesh reset
  typedef type (port_req.aw) port_ax_t;
  typedef type (port_rsp.b) port_b_t;

  port_ax_t aw_fields;
  port_ax_t ar_fields;
  port_b_t  up_b_fields;
  port_b_t  b_fields;
  logic     unused_fields;

  assign aw_fields     = port_ax_t'(port_req.aw);
  assign ar_fields     = port_ax_t'(port_req.ar);
  assign up_b_fields   = port_b_t'(u_b);
  assign unused_fields = ^{aw_fields, ar_fields};

  always_comb begin
    b_fields      = '0;
    b_fields.id   = b_id;
    b_fields.resp = b_resp;
  end

  assign ep_b = b_fields;

  gx_conv_init_owe #(
    .IdWidth   (IdWidth),
    .DataWidth (PortBits),
    .NumIds    (Cfg.NumIds),
    .ReadDepth (Cfg.ReadTags),
    .WriteDepth(Cfg.WriteTags),
    .Capture   (!Async)
  ) u_owe (
    .clk        (port_clk),
    .rst_n      (ep_rst),
    .mesh_down  (mesh_down),
    .aw_valid   (port_req.aw_valid),
    .aw_ready   (ep_aw_ready),
    .aw_id      (aw_fields.id),
    .aw_len     (aw_fields.len),
    .w_valid    (port_req.w_valid),
    .w_ready    (ep_w_ready),
    .ar_valid   (port_req.ar_valid),
    .ar_ready   (ep_ar_ready),
    .ar_id      (ar_fields.id),
    .ar_len     (ar_fields.len),
    .r_valid    (ep_r_valid),
    .r_ready    (port_req.r_ready),
    .r_id       (ep_r.id),
    .r_data     (ep_r.data),
    .r_resp     (ep_r.resp),
    .r_last     (ep_r.last),
    .b_valid    (ep_b_valid),
    .b_ready    (port_req.b_ready),
    .b_id       (b_id),
    .b_resp     (b_resp),
    .up_aw_valid(u_aw_valid),
    .up_aw_ready(u_aw_ready),
    .up_w_valid (u_w_valid),
    .up_w_ready (u_w_ready),
    .up_ar_valid(u_ar_valid),
    .up_ar_ready(u_ar_ready),
    .up_r_valid (u_r_valid),
    .up_r_ready (u_r_ready),
    .up_r_id    (u_r.id),
    .up_r_data  (u_r.data),
    .up_r_resp  (u_r.resp),
    .up_r_last  (u_r.last),
    .up_b_valid (u_b_valid),
    .up_b_ready (u_b_ready),
    .up_b_id    (up_b_fields.id),
    .up_b_resp  (up_b_fields.resp)
  );

  // Width conversion on the mesh clock
  assign m_b_valid = axi_rsp.b_valid;
  assign m_b       = axi_rsp.b;

  typedef type (axi_req.aw) ax_t;

  ax_t                        nif_aw;
  ax_t                        nif_ar;
  logic                       nif_aw_valid;
  logic                       nif_w_valid;
  logic                       nif_w_ready;
  logic [  Cfg.FlitWidth-1:0] nif_w_data;
  logic [Cfg.FlitWidth/8-1:0] nif_w_strb;
  logic                       nif_w_last;
  logic                       w_valid;
  logic [  Cfg.FlitWidth-1:0] w_data;
  logic [Cfg.FlitWidth/8-1:0] w_strb;
  logic                       w_last;
  logic                       nif_ar_valid;
  logic                       nif_r_ready;

  always_comb begin
    axi_req          = '0;
    axi_req.aw       = nif_aw;
    axi_req.aw_valid = nif_aw_valid;
    axi_req.w.data   = w_data;
    axi_req.w.strb   = w_strb;
    axi_req.w.last   = w_last;
    axi_req.w_valid  = w_valid;
    axi_req.b_ready  = m_b_ready;
    axi_req.ar       = nif_ar;
    axi_req.ar_valid = nif_ar_valid;
    axi_req.r_ready  = nif_r_ready;
  end

  assign w_valid     = nif_w_valid;
  assign w_data      = nif_w_data;
  assign w_strb      = nif_w_strb;
  assign w_last      = nif_w_last;
  assign nif_w_ready = axi_rsp.w_ready;

  // Requests of a port that goes into reset are dropped if the initiator has
  // not taken them yet, as it takes nothing while ep_in_reset is high
  if (PortLog == FlitLog) begin : g_flit_width
    assign nif_aw = ax_t'(m_aw);
    assign nif_ar = ax_t'(m_ar);
    assign nif_aw_valid = m_aw_valid && !req_drop;
    assign nif_w_valid = m_w_valid && !req_drop;
    assign nif_w_data = m_w.data;
    assign nif_w_strb = m_w.strb;
    assign nif_w_last = m_w.last;
    assign nif_ar_valid = m_ar_valid && !req_drop;
    assign nif_r_ready = m_r_ready;

    assign m_aw_ready = axi_rsp.aw_ready || req_drop;
    assign m_w_ready = nif_w_ready || req_drop;
    assign m_ar_ready = axi_rsp.ar_ready || req_drop;
    assign m_r_valid = axi_rsp.r_valid;
    assign m_r = '{
            id: axi_rsp.r.id,
            data: axi_rsp.r.data,
            resp: axi_rsp.r.resp,
            last: axi_rsp.r.last
        };
  end else begin : g_convert
    logic           info_ready;
    logic           track_ready;
    logic           unused_w_last;
    ax_t            aw;
    ax_t            ar;
    gx_conv_shape_t aw_shape;
    gx_conv_shape_t ar_shape;

    // Packing, only from a port narrower than the flit
    assign aw = ax_t'(m_aw);
    assign ar = ax_t'(m_ar);
    assign aw_shape = pack_shape(
        aw.addr[11:0], aw.len, aw.size, aw.burst, PortLog < FlitLog && aw.cache[1], FlitLog
    );
    assign ar_shape = pack_shape(
        ar.addr[11:0], ar.len, ar.size, ar.burst, PortLog < FlitLog && ar.cache[1], FlitLog
    );

    always_comb begin
      nif_aw            = aw;
      nif_aw.addr[11:0] = aw_shape.addr;
      nif_aw.len        = aw_shape.len;
      nif_aw.size       = aw_shape.size;
      nif_aw.burst      = aw_shape.burst;
      nif_ar            = ar;
      nif_ar.addr[11:0] = ar_shape.addr;
      nif_ar.len        = ar_shape.len;
      nif_ar.size       = ar_shape.size;
      nif_ar.burst      = ar_shape.burst;
    end

    // AW and AR wait only for room in the converter's own queues
    assign nif_aw_valid = m_aw_valid && info_ready && !req_drop;
    assign nif_ar_valid = m_ar_valid && track_ready && !req_drop;

    assign m_aw_ready    = (axi_rsp.aw_ready && info_ready) || req_drop;
    assign m_ar_ready    = (axi_rsp.ar_ready && track_ready) || req_drop;
    assign unused_w_last = m_w.last;

    // A wide beat at a mesh-clock port is taken whole before its pieces go
    // out, so a port reset never leaves part of an untaken beat written.
    // Eight bursts cover the five AWs the initiator takes before any W
    // beat, so a converter port takes as many AWs as a port without one.
    gx_conv_wconv #(
      .InBytesLog (PortLog),
      .OutBytesLog(FlitLog),
      .Depth      (8),
      .InReg      (!Async && PortLog > FlitLog)
    ) u_wconv (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (req_drop),
      .info_valid(m_aw_valid && axi_rsp.aw_ready),
      .info_ready(info_ready),
      .info_addr (aw.addr[11:0]),
      .info_len  (aw.len),
      .info_size (aw.size),
      .info_burst(aw.burst),
      .info_pack (aw_shape.pack),
      .in_valid  (m_w_valid),
      .in_ready  (m_w_ready),
      .in_data   (m_w.data),
      .in_strb   (m_w.strb),
      .out_valid (nif_w_valid),
      .out_ready (nif_w_ready),
      .out_data  (nif_w_data),
      .out_strb  (nif_w_strb),
      .out_last  (nif_w_last)
    );

    gx_conv_rconv #(
      .InBytesLog (FlitLog),
      .OutBytesLog(PortLog),
      .KeyWidth   (IdWidth),
      .NumSlots   (Cfg.NumIds),
      .Cam        (1'b1),
      .Depth      (TrackDepth),
      .PerSlot    (1'b0)
    ) u_rconv (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (!mesh_open),
      .burst_valid(m_ar_valid && axi_rsp.ar_ready),
      .burst_ready(track_ready),
      .burst_key  (ar.id),
      .burst_addr (ar.addr[11:0]),
      .burst_len  (ar.len),
      .burst_size (ar.size),
      .burst_type (ar.burst),
      .burst_pack (ar_shape.pack),
      .in_valid   (axi_rsp.r_valid),
      .in_ready   (nif_r_ready),
      .in_id      (axi_rsp.r.id),
      .in_data    (axi_rsp.r.data),
      .in_resp    (axi_rsp.r.resp),
      .in_last    (axi_rsp.r.last),
      .out_valid  (m_r_valid),
      .out_ready  (m_r_ready),
      .out_id     (m_r.id),
      .out_data   (m_r.data),
      .out_resp   (m_r.resp),
      .out_last   (m_r.last)
    );
  end

`ifndef SYNTHESIS
  // Port side, on the port clock
  // verilog_format: off
  port_r_held : assert property (@(posedge port_clk) disable iff (!ep_rst)
      port_rsp.r_valid && !port_req.r_ready |=> port_rsp.r_valid && $stable(port_rsp.r));

  port_b_held : assert property (@(posedge port_clk) disable iff (!ep_rst)
      port_rsp.b_valid && !port_req.b_ready |=> port_rsp.b_valid && $stable(port_rsp.b));

  // Interface side, where a port reset withdraws what the initiator has not
  // taken
  nif_aw_held : assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.aw_valid && !axi_rsp.aw_ready |=>
      (axi_req.aw_valid && $stable(axi_req.aw)) || ep_in_reset);

  nif_w_held : assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.w_valid && !axi_rsp.w_ready |=>
      (axi_req.w_valid && $stable(axi_req.w)) || ep_in_reset);

  nif_ar_held : assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.ar_valid && !axi_rsp.ar_ready |=>
      (axi_req.ar_valid && $stable(axi_req.ar)) || ep_in_reset);

  // From the second edge of a reset, so that a start with the reset already
  // low (no falling edge) is not flagged
  port_quiet_in_reset : assert property (@(posedge port_clk)
      !ep_rst ##1 !ep_rst |-> !port_rsp.aw_ready && !port_rsp.w_ready && !port_rsp.ar_ready &&
                    !port_rsp.r_valid && !port_rsp.b_valid);
  // verilog_format: on
`endif

endmodule

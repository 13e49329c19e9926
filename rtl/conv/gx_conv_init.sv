// Width and clock converter of an initiator port
//
// A mesh-clock port takes AR, AW and W into two-entry input buffers from
// registered readies, and an asynchronous port writes them straight into its
// crossing FIFOs. On the mesh side a port narrower than the flit packs a
// modifiable burst into flit-width beats (from the buffer head, or into a
// register after the crossing), W beats are merged or cut to the flit width by
// the AW address, and R flits are unpacked back into the manager's beats by the
// address of their burst. R and B leave the port from two-entry output
// registers, and the port side completes every transaction handed over with
// SLVERR when the mesh is reset.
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
  localparam int unsigned BurstCountWidth = $clog2(TrackDepth + 1);

  // The port side holds an ID from the AR or AW handshake to the last
  // response at the port, the initiator's own limit plus the buffers on both
  // sides of it, so it gets twice the initiator's ID slots. The read
  // converter holds one from the initiator's AR handshake to the last R flit,
  // which adds the initiator's slot, the R flit register and the lookup stage
  // to that limit. Its lookup is on the R flit path, so it gets only as many
  // as it needs.
  localparam int unsigned PortSlots = 2 * Cfg.NumIds;
  localparam int unsigned TrackSlots = Cfg.NumIds + 8;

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

  typedef type (port_req.aw) port_ax_t;
  typedef type (port_rsp.b) port_b_t;
  typedef type (axi_req.aw) ax_t;

  // A request together with its packed form
  typedef struct packed {
    ax_t            ax;
    gx_conv_shape_t shape;
  } packed_ax_t;

  // A mesh-clock port narrower than the flit packs a request as it enters
  // its input buffer
  localparam bit PackAtPort = !Async && PortLog < FlitLog;
  localparam int unsigned BufAxWidth = PackAtPort ? $bits(packed_ax_t) : AxWidth;

  // Port side, on the port clock
  w_t                     ep_w;
  port_ax_t               ar_fields;
  port_ax_t               aw_fields;
  logic                   port_clk;
  logic                   ep_rst;
  logic                   ep_up;
  logic                   mesh_down;
  logic                   ar_fire;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   ep_ar_ready;
  logic                   ep_aw_ready;
  logic                   ep_w_ready;
  logic                   ar_ok;
  logic                   aw_ok;
  logic                   w_ok;
  logic                   completing;
  logic                   ar_room;
  logic                   aw_room;
  logic                   w_room;
  logic                   port_hold;
  logic                   ep_r_valid;
  r_t                     ep_r;
  logic                   ep_b_valid;
  logic     [IdWidth-1:0] b_id;
  logic     [        1:0] b_resp;
  port_b_t                ep_b;

  assign ep_w = '{
      data: port_req.w.data[PortBits-1:0],
      strb: port_req.w.strb[PortBits/8-1:0],
      last: port_req.w.last
    };

  assign ar_fields = port_ax_t'(port_req.ar);
  assign aw_fields = port_ax_t'(port_req.aw);

  // Only the ID and length of a request reach the port side's trackers
  logic unused_fields;
  assign unused_fields = ^{ar_fields, aw_fields};
  assign ar_fire = port_req.ar_valid && port_rsp.ar_ready;
  assign aw_fire = port_req.aw_valid && port_rsp.aw_ready;
  assign w_fire = port_req.w_valid && port_rsp.w_ready;

  always_comb begin
    ep_b      = '0;
    ep_b.id   = b_id;
    ep_b.resp = b_resp;
  end

  // The port reset also gates the handshake outputs, so they are low from
  // the moment the reset is asserted whatever state the registers are in. A
  // mesh-clock port gates its READYs through the flop that also decides
  // which of its loads to drop.
  always_comb begin
    port_rsp                      = '0;
    port_rsp.aw_ready             = ep_aw_ready && ep_up;
    port_rsp.w_ready              = ep_w_ready && ep_up;
    port_rsp.ar_ready             = ep_ar_ready && ep_up;
    port_rsp.b_valid              = ep_b_valid && ep_rst_n;
    port_rsp.b                    = ep_b;
    port_rsp.r_valid              = ep_r_valid && ep_rst_n;
    port_rsp.r.id                 = ep_r.id;
    port_rsp.r.data[PortBits-1:0] = ep_r.data;
    port_rsp.r.resp               = ep_r.resp;
    port_rsp.r.last               = ep_r.last;
  end

  // Mesh side at the port width
  logic                    mesh_open;
  logic                    req_drop;
  logic                    m_aw_valid;
  logic                    m_aw_pop;
  ax_t                     m_aw;
  logic                    m_w_valid;
  logic                    m_w_pop;
  w_t                      m_w;
  logic                    m_ar_valid;
  logic                    m_ar_pop;
  ax_t                     m_ar;
  packed_ax_t              ar_here;
  packed_ax_t              aw_here;
  logic                    m_r_valid;
  logic                    m_r_ready;
  r_t                      m_r;
  logic                    m_b_valid;
  logic                    m_b_ready;
  logic       [BWidth-1:0] m_b;

  // Responses between the mesh side and the port side
  logic                    up_r_valid;
  logic                    up_r_ready;
  r_t                      up_r;
  logic                    up_b_valid;
  logic                    up_b_ready;
  port_b_t                 up_b;
  logic                    up_r_room_next;
  logic                    up_b_room_next;
  logic                    r_sink_ready;
  logic                    b_sink_ready;

  assign ep_in_reset = !mesh_open;
  assign req_drop    = !mesh_open;

  // Responses for a port that is in reset are taken and dropped
  assign m_r_ready   = r_sink_ready || !mesh_open;
  assign m_b_ready   = b_sink_ready || !mesh_open;

  if (Async) begin : g_async
    logic               ep_live;
    logic               ep_open;
    logic               cross_aw_ready;
    logic               cross_w_ready;
    logic               cross_ar_ready;
    logic [        4:0] w_level;
    logic               unused_w_level;
    logic               m_aw_ready;
    logic               m_w_ready;
    logic               m_ar_ready;
    logic [AxWidth-1:0] cross_aw;
    logic [AxWidth-1:0] cross_ar;
    logic [ BWidth-1:0] cross_b;

    assign unused_w_level = ^w_level;

    // The initiator takes nothing until its transactions from before a port
    // reset have finished, and the crossing must not take new requests at the
    // port before that either. The hold is up before the gate can reopen,
    // because it rises one cycle after the mesh side sees the port go down.
    gx_sync #(
      .Stages(2),
      .Width (1)
    ) u_hold_sync (
      .clk  (ep_clk),
      .rst_n(ep_live),
      .d    (ep_hold),
      .q    (port_hold)
    );

    // The FIFO ends are written from the port with the handshake alone
    assign ep_ar_ready = ar_ok && !port_hold && cross_ar_ready;
    assign ep_aw_ready = aw_ok && !port_hold && cross_aw_ready;
    assign ep_w_ready  = w_ok && (completing || cross_w_ready);
    assign ar_room     = 1'b1;
    assign aw_room     = 1'b1;
    assign w_room      = 1'b1;

    // The port's own reset state is only needed at a target port
    logic port_up;
    logic rsp_clear;
    logic unused_port_state;
    assign unused_port_state = ^{port_up, rsp_clear, up_r_room_next, up_b_room_next};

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
      .in_aw_valid (port_req.aw_valid && aw_ok && !port_hold),
      .in_aw_ready (cross_aw_ready),
      .in_aw       (port_req.aw),
      .in_w_valid  (port_req.w_valid && w_ok && !completing),
      .in_w_ready  (cross_w_ready),
      .in_w        (ep_w),
      .in_ar_valid (port_req.ar_valid && ar_ok && !port_hold),
      .in_ar_ready (cross_ar_ready),
      .in_ar       (port_req.ar),
      .out_aw_valid(m_aw_valid),
      .out_aw_ready(m_aw_ready),
      .out_aw      (cross_aw),
      .out_w_valid (m_w_valid),
      .out_w_ready (m_w_ready),
      .out_w       (m_w),
      .out_w_level (w_level),
      .out_ar_valid(m_ar_valid),
      .out_ar_ready(m_ar_ready),
      .out_ar      (cross_ar),
      .in_r_valid  (m_r_valid),
      .in_r_ready  (r_sink_ready),
      .in_r        (m_r),
      .in_b_valid  (m_b_valid),
      .in_b_ready  (b_sink_ready),
      .in_b        (m_b),
      .out_r_valid (up_r_valid),
      .out_r_ready (up_r_ready),
      .out_r       (up_r),
      .out_b_valid (up_b_valid),
      .out_b_ready (up_b_ready),
      .out_b       (cross_b)
    );

    // The crossing's read registers are the mesh-side heads
    assign m_aw = ax_t'(cross_aw);
    assign m_ar = ax_t'(cross_ar);
    assign ar_here.ax = m_ar;
    assign ar_here.shape = pack_shape(
      m_ar.addr[11:0], m_ar.len, m_ar.size, m_ar.burst, PortLog < FlitLog && m_ar.cache[1], FlitLog
    );
    assign aw_here.ax = m_aw;
    assign aw_here.shape = pack_shape(
      m_aw.addr[11:0], m_aw.len, m_aw.size, m_aw.burst, PortLog < FlitLog && m_aw.cache[1], FlitLog
    );
    assign up_b = port_b_t'(cross_b);
    assign m_aw_ready = m_aw_pop;
    assign m_w_ready = m_w_pop;
    assign m_ar_ready = m_ar_pop;
    assign port_clk = ep_clk;
    assign ep_rst = ep_live;
    assign ep_up = ep_rst_n;
    assign mesh_down = !ep_open;
  end else begin : g_same_clock
    logic ep_live;
    logic ep_open;
    logic ep_mesh_up;
    logic mesh_up;
    logic unused_gate;
    logic unused_ep_clk;

    // Each side sees the other's reset only through the gate's synchronizers,
    // as at an asynchronous port, and clears its flops with its own reset
    gx_conv_gate u_gate (
      .ep_clk    (clk),
      .ep_rst_n  (ep_rst_n),
      .clk       (clk),
      .rst_n     (rst_n),
      .ep_live   (ep_live),
      .ep_open   (ep_open),
      .ep_mesh_up(ep_mesh_up),
      .mesh_up   (mesh_up),
      .mesh_open (mesh_open)
    );

    // After a mesh reset the port side opens two cycles before the mesh
    // side, which drops what it takes from the buffers until it is open too.
    // So the port side waits two more cycles before it takes new requests.
    logic [1:0] ep_open_q;

    always_ff @(posedge clk or negedge ep_live) begin
      if (!ep_live) ep_open_q <= '0;
      else ep_open_q <= {ep_open_q[0], ep_open};
    end

    // Loads cut by the port reset
    logic reset_live;

    gx_live_sample u_live (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_rst_n(ep_rst_n),
      .up        (ep_up),
      .live      (reset_live)
    );

    assign unused_gate   = ^{ep_mesh_up, mesh_up};
    assign unused_ep_clk = ep_clk;
    assign port_clk      = clk;
    assign ep_rst        = ep_live;
    assign mesh_down     = !(ep_open && &ep_open_q);
    assign port_hold     = ep_hold;

    assign ep_ar_ready   = ar_ok;
    assign ep_aw_ready   = aw_ok;
    assign ep_w_ready    = w_ok;

    logic [1:0] ar_count;
    logic [1:0] aw_count;
    logic [1:0] w_count;
    logic [1:0] ar_held;
    logic [1:0] aw_held;
    logic [1:0] w_held;
    logic       ar_full;
    logic       aw_full;
    logic       w_full;
    logic       unused_full;

    assign unused_full = ^{ar_full, aw_full, w_full, ar_held, aw_held, w_held};

    // Packing at a narrow port, so that the initiator's decode starts from
    // the buffer head register
    logic [BufAxWidth-1:0] ar_in;
    logic [BufAxWidth-1:0] ar_head;
    logic [BufAxWidth-1:0] aw_in;
    logic [BufAxWidth-1:0] aw_head;

    if (PackAtPort) begin : g_pack_in
      packed_ax_t ar_packed;
      packed_ax_t aw_packed;

      assign ar_packed.ax = ax_t'(port_req.ar);
      assign ar_packed.shape = pack_shape(
        port_req.ar.addr[11:0],
        port_req.ar.len,
        port_req.ar.size,
        port_req.ar.burst,
        port_req.ar.cache[1],
        FlitLog
      );
      assign aw_packed.ax = ax_t'(port_req.aw);
      assign aw_packed.shape = pack_shape(
        port_req.aw.addr[11:0],
        port_req.aw.len,
        port_req.aw.size,
        port_req.aw.burst,
        port_req.aw.cache[1],
        FlitLog
      );
      assign ar_in = ar_packed;
      assign aw_in = aw_packed;
      assign ar_here = packed_ax_t'(ar_head);
      assign aw_here = packed_ax_t'(aw_head);
    end else begin : g_plain_in
      ax_t ar_plain;
      ax_t aw_plain;

      assign ar_in = port_req.ar;
      assign aw_in = port_req.aw;
      assign ar_plain = ax_t'(ar_head);
      assign aw_plain = ax_t'(aw_head);
      assign ar_here.ax = ar_plain;
      assign ar_here.shape = pack_shape(
        ar_plain.addr[11:0], ar_plain.len, ar_plain.size, ar_plain.burst, 1'b0, FlitLog
      );
      assign aw_here.ax = aw_plain;
      assign aw_here.shape = pack_shape(
        aw_plain.addr[11:0], aw_plain.len, aw_plain.size, aw_plain.burst, 1'b0, FlitLog
      );
    end

    assign m_ar = ar_here.ax;
    assign m_aw = aw_here.ax;

    // Input buffers on the mesh side, cleared by the mesh reset alone. A
    // handshake cut by the port reset sets one valid bit or none, and the
    // buffer drops it again when the reset fell before the next falling edge.
    // A port reset drops what the initiator has not taken once req_drop rises.
    gx_load_buf #(
      .Depth(2),
      .Width(BufAxWidth)
    ) u_ar_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .live      (reset_live),
      .store_data(ar_in),
      .load      (ar_fire),
      .pop       (m_ar_pop),
      .valid     (m_ar_valid),
      .head      (ar_head),
      .count     (ar_count),
      .held_count(ar_held)
    );

    assign ar_full = ar_count == 2'd2;

    gx_load_buf #(
      .Depth(2),
      .Width(BufAxWidth)
    ) u_aw_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .live      (reset_live),
      .store_data(aw_in),
      .load      (aw_fire),
      .pop       (m_aw_pop),
      .valid     (m_aw_valid),
      .head      (aw_head),
      .count     (aw_count),
      .held_count(aw_held)
    );

    assign aw_full = aw_count == 2'd2;

    gx_load_buf #(
      .Depth(2),
      .Width(WWidth)
    ) u_w_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .live      (reset_live),
      .store_data(ep_w),
      .load      (w_fire && !completing),
      .pop       (m_w_pop),
      .valid     (m_w_valid),
      .head      (m_w),
      .count     (w_count),
      .held_count(w_held)
    );

    assign w_full  = w_count == 2'd2;

    // Room for one more in the next cycle, with a handshake assumed in this
    // one whenever READY is high
    assign ar_room = 32'(ar_count) - 32'(m_ar_pop) + 32'(ar_ok) <= 1;
    assign aw_room = 32'(aw_count) - 32'(m_aw_pop) + 32'(aw_ok) <= 1;
    assign w_room  = 32'(w_count) - 32'(m_w_pop) + 32'(w_ok) <= 1;

    // Responses go straight to the port side's output registers. The mesh
    // side takes its readies from copies of the port side's room registers,
    // which load the same value and are cleared by the mesh reset, so a port
    // reset never moves a ready that the mesh side samples.
    logic r_room_mesh_q;
    logic b_room_mesh_q;
    logic unused_room;

    assign unused_room = ^{up_r_ready, up_b_ready};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        r_room_mesh_q <= 1'b0;
        b_room_mesh_q <= 1'b0;
      end else begin
        r_room_mesh_q <= up_r_room_next;
        b_room_mesh_q <= up_b_room_next;
      end
    end

    assign up_r_valid   = m_r_valid;
    assign up_r         = m_r;
    assign r_sink_ready = r_room_mesh_q;
    assign up_b_valid   = m_b_valid;
    assign up_b         = port_b_t'(m_b);
    assign b_sink_ready = b_room_mesh_q;
  end

  // Port side
  gx_conv_init_owe #(
    .IdWidth   (IdWidth),
    .DataWidth (PortBits),
    .NumSlots  (PortSlots),
    .ReadDepth (Cfg.ReadTags),
    .WriteDepth(Cfg.WriteTags)
  ) u_owe (
    .clk           (port_clk),
    .rst_n         (ep_rst),
    .mesh_down     (mesh_down),
    .ar_room       (ar_room),
    .aw_room       (aw_room),
    .w_room        (w_room),
    .hold          (Async ? 1'b0 : port_hold),
    .ar_ok         (ar_ok),
    .aw_ok         (aw_ok),
    .w_ok          (w_ok),
    .completing    (completing),
    .ar_fire       (ar_fire),
    .ar_id         (ar_fields.id),
    .ar_len        (ar_fields.len),
    .aw_fire       (aw_fire),
    .aw_id         (aw_fields.id),
    .aw_len        (aw_fields.len),
    .w_fire        (w_fire),
    .r_valid       (ep_r_valid),
    .r_ready       (port_req.r_ready),
    .r_id          (ep_r.id),
    .r_data        (ep_r.data),
    .r_resp        (ep_r.resp),
    .r_last        (ep_r.last),
    .b_valid       (ep_b_valid),
    .b_ready       (port_req.b_ready),
    .b_id          (b_id),
    .b_resp        (b_resp),
    .up_r_valid    (up_r_valid),
    .up_r_ready    (up_r_ready),
    .up_r_room_next(up_r_room_next),
    .up_r_id       (up_r.id),
    .up_r_data     (up_r.data),
    .up_r_resp     (up_r.resp),
    .up_r_last     (up_r.last),
    .up_b_valid    (up_b_valid),
    .up_b_ready    (up_b_ready),
    .up_b_room_next(up_b_room_next),
    .up_b_id       (up_b.id),
    .up_b_resp     (up_b.resp)
  );

  // Width conversion on the mesh clock
  assign m_b_valid = axi_rsp.b_valid;
  assign m_b       = axi_rsp.b;

  ax_t                        nif_aw;
  ax_t                        nif_ar;
  logic                       nif_aw_valid;
  logic                       nif_ar_valid;
  logic                       nif_w_valid;
  logic [  Cfg.FlitWidth-1:0] nif_w_data;
  logic [Cfg.FlitWidth/8-1:0] nif_w_strb;
  logic                       nif_w_last;
  logic                       nif_r_ready;

  always_comb begin
    axi_req          = '0;
    axi_req.aw       = nif_aw;
    axi_req.aw_valid = nif_aw_valid;
    axi_req.w.data   = nif_w_data;
    axi_req.w.strb   = nif_w_strb;
    axi_req.w.last   = nif_w_last;
    axi_req.w_valid  = nif_w_valid;
    axi_req.b_ready  = m_b_ready;
    axi_req.ar       = nif_ar;
    axi_req.ar_valid = nif_ar_valid;
    axi_req.r_ready  = nif_r_ready;
  end

  // Requests of a port that goes into reset are dropped if the initiator has
  // not taken them yet, as it takes nothing while ep_in_reset is high
  if (PortLog == FlitLog) begin : g_flit_width
    logic unused_here;
    assign unused_here = ^{ar_here, aw_here};
    assign nif_aw = m_aw;
    assign nif_ar = m_ar;
    assign nif_aw_valid = m_aw_valid && !req_drop;
    assign nif_w_valid = m_w_valid && !req_drop;
    assign nif_w_data = m_w.data;
    assign nif_w_strb = m_w.strb;
    assign nif_w_last = m_w.last;
    assign nif_ar_valid = m_ar_valid && !req_drop;
    assign nif_r_ready = m_r_ready;

    assign m_aw_pop = m_aw_valid && (axi_rsp.aw_ready || req_drop);
    assign m_w_pop = m_w_valid && (axi_rsp.w_ready || req_drop);
    assign m_ar_pop = m_ar_valid && (axi_rsp.ar_ready || req_drop);
    assign m_r_valid = axi_rsp.r_valid;
    assign m_r = '{
        id: axi_rsp.r.id,
        data: axi_rsp.r.data,
        resp: axi_rsp.r.resp,
        last: axi_rsp.r.last
      };
  end else begin : g_convert
    // The heads are taken with their packed form
    logic unused_heads;
    assign unused_heads = ^{m_ar, m_aw};

    logic       info_ready;
    logic       ar_src_valid;
    logic       ar_src_pop;
    packed_ax_t ar_src;
    logic       aw_src_valid;
    logic       aw_src_pop;
    packed_ax_t aw_src;
    logic       burst_push;
    logic       burst_ready;
    logic       burst_pend_q;
    packed_ax_t burst_pend_ax_q;
    logic       w_take;
    logic       burst_room_q;
    logic       unused_w_last;

    if (Async && PortLog < FlitLog) begin : g_pack_reg
      // The packed burst is registered after the crossing, so the initiator
      // decodes from a register
      logic [1:0] ar_count;
      logic [1:0] aw_count;
      logic [1:0] ar_next;
      logic [1:0] aw_next;
      logic       ar_full;
      logic       aw_full;
      logic       unused_count;

      assign unused_count = ^{ar_count, aw_count, ar_next, aw_next};
      assign m_ar_pop     = m_ar_valid && (!ar_full || req_drop);
      assign m_aw_pop     = m_aw_valid && (!aw_full || req_drop);

      gx_head_buf #(
        .Depth(2),
        .Width($bits(packed_ax_t))
      ) u_ar_pack (
        .clk       (clk),
        .rst_n     (rst_n),
        .store     ((m_ar_valid && !ar_full && !req_drop) || ar_src_pop),
        .store_data(ar_here),
        .load      (m_ar_valid && !ar_full && !req_drop),
        .pop       (ar_src_pop),
        .valid     (ar_src_valid),
        .head      (ar_src),
        .count     (ar_count),
        .count_next(ar_next)
      );

      assign ar_full = ar_count == 2'd2;

      gx_head_buf #(
        .Depth(2),
        .Width($bits(packed_ax_t))
      ) u_aw_pack (
        .clk       (clk),
        .rst_n     (rst_n),
        .store     ((m_aw_valid && !aw_full && !req_drop) || aw_src_pop),
        .store_data(aw_here),
        .load      (m_aw_valid && !aw_full && !req_drop),
        .pop       (aw_src_pop),
        .valid     (aw_src_valid),
        .head      (aw_src),
        .count     (aw_count),
        .count_next(aw_next)
      );

      assign aw_full = aw_count == 2'd2;
    end else begin : g_pack_here
      assign ar_src       = ar_here;
      assign ar_src_valid = m_ar_valid;
      assign m_ar_pop     = ar_src_pop;
      assign aw_src       = aw_here;
      assign aw_src_valid = m_aw_valid;
      assign m_aw_pop     = aw_src_pop;
    end

    always_comb begin
      nif_aw            = aw_src.ax;
      nif_aw.addr[11:0] = aw_src.shape.addr;
      nif_aw.len        = aw_src.shape.len;
      nif_aw.size       = aw_src.shape.size;
      nif_aw.burst      = aw_src.shape.burst;
      nif_ar            = ar_src.ax;
      nif_ar.addr[11:0] = ar_src.shape.addr;
      nif_ar.len        = ar_src.shape.len;
      nif_ar.size       = ar_src.shape.size;
      nif_ar.burst      = ar_src.shape.burst;
    end

    // AW and AR wait only for room in the converter's own queues, both
    // known from registers
    assign nif_aw_valid  = aw_src_valid && info_ready && !req_drop;
    assign nif_ar_valid  = ar_src_valid && burst_room_q && !req_drop;
    assign aw_src_pop    = aw_src_valid && ((axi_rsp.aw_ready && info_ready) || req_drop);
    assign ar_src_pop    = ar_src_valid && ((axi_rsp.ar_ready && burst_room_q) || req_drop);
    assign burst_push    = nif_ar_valid && axi_rsp.ar_ready;
    assign m_w_pop       = m_w_valid && w_take;
    assign unused_w_last = m_w.last;

    // A burst reaches the read converter's queues one cycle after the
    // initiator takes it, from a register, because the initiator's ready is
    // late in the cycle. Its first R flit comes back much later. The burst
    // is copied in every cycle, so that the ready only reaches the valid.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst_pend_q    <= 1'b0;
        burst_pend_ax_q <= '0;
      end else begin
        burst_pend_q    <= burst_push && !req_drop;
        burst_pend_ax_q <= ar_src;
      end
    end

    // Bursts held by the read converter, counted down when their last beat
    // leaves it, which is no earlier than its queue lets the burst go
    logic [BurstCountWidth-1:0] bursts_q;
    logic                       burst_done;
    logic                       room_after_push;
    logic                       room_after_idle;

    assign burst_done = m_r_valid && m_r_ready && m_r.last;

    // The next room is worked out for both outcomes of this cycle's AR, and
    // the late ar_ready only selects one. Room offered with an AR then stays
    // until the AR is taken, as the handshake requires.
    assign room_after_push = 32'(bursts_q) + 2 <= TrackDepth;
    assign room_after_idle = 32'(bursts_q) + 1 <= TrackDepth;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bursts_q     <= '0;
        burst_room_q <= 1'b0;
      end else if (req_drop) begin
        bursts_q     <= '0;
        burst_room_q <= 1'b0;
      end else begin
        bursts_q     <= bursts_q + BurstCountWidth'(burst_push) - BurstCountWidth'(burst_done);
        burst_room_q <= burst_push ? room_after_push : room_after_idle;
      end
    end

    logic                       conv_w_valid;
    logic                       conv_w_ready;
    logic [  Cfg.FlitWidth-1:0] conv_w_data;
    logic [Cfg.FlitWidth/8-1:0] conv_w_strb;
    logic                       conv_w_last;
    logic                       w_out_valid_q;

    // A wide beat at a mesh-clock port is taken whole before its pieces go
    // out, because it comes from the W input buffer. Eight bursts cover the
    // seven AWs the port and the initiator take before any W beat, so a
    // converter port takes as many AWs as a port without one.
    gx_conv_wconv #(
      .InBytesLog (PortLog),
      .OutBytesLog(FlitLog),
      .Depth      (8),
      .InReg      (1'b0)
    ) u_wconv (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (req_drop),
      .info_valid(nif_aw_valid && axi_rsp.aw_ready),
      .info_ready(info_ready),
      .info_addr (aw_src.ax.addr[11:0]),
      .info_len  (aw_src.ax.len),
      .info_size (aw_src.ax.size),
      .info_burst(aw_src.ax.burst),
      .info_pack (aw_src.shape.pack),
      .in_valid  (m_w_valid),
      .in_ready  (w_take),
      .in_data   (m_w.data),
      .in_strb   (m_w.strb),
      .out_valid (conv_w_valid),
      .out_ready (conv_w_ready),
      .out_data  (conv_w_data),
      .out_strb  (conv_w_strb),
      .out_last  (conv_w_last)
    );

    // Converted W beats leave through a register into the initiator's W
    // intake. A port reset hides the registered beat at once, as the
    // converter hides its own.
    assign conv_w_ready = !w_out_valid_q || axi_rsp.w_ready;
    assign nif_w_valid  = w_out_valid_q && !req_drop;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) w_out_valid_q <= 1'b0;
      else if (req_drop) w_out_valid_q <= 1'b0;
      else if (conv_w_valid && conv_w_ready) w_out_valid_q <= 1'b1;
      else if (axi_rsp.w_ready) w_out_valid_q <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (conv_w_valid && conv_w_ready) begin
        nif_w_data <= conv_w_data;
        nif_w_strb <= conv_w_strb;
        nif_w_last <= conv_w_last;
      end
    end

    // R flits enter a two-entry register from registered room, so the
    // reorder buffer's ready is a register and the burst lookup starts from
    // one
    typedef struct packed {
      logic [IdWidth-1:0]       id;
      logic [Cfg.FlitWidth-1:0] data;
      logic [1:0]               resp;
      logic                     last;
    } flit_r_t;

    flit_r_t       in_r;
    flit_r_t       in_front;
    logic          in_valid;
    logic          in_pop;
    logic          in_ready;
    logic          in_full;
    logic    [1:0] in_count;
    logic    [1:0] in_next;
    logic          in_room_q;
    logic          unused_in_full;

    assign unused_in_full = ^{in_full, in_next};
    assign in_r = '{
        id: axi_rsp.r.id,
        data: axi_rsp.r.data,
        resp: axi_rsp.r.resp,
        last: axi_rsp.r.last
      };
    assign nif_r_ready = in_room_q;
    assign in_pop = in_valid && in_ready;

    gx_head_buf #(
      .Depth(2),
      .Width($bits(flit_r_t))
    ) u_r_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .store     ((axi_rsp.r_valid && in_room_q) || in_pop),
      .store_data(in_r),
      .load      (axi_rsp.r_valid && in_room_q),
      .pop       (in_pop),
      .valid     (in_valid),
      .head      (in_front),
      .count     (in_count),
      .count_next(in_next)
    );

    assign in_full = in_count == 2'd2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_room_q <= 1'b0;
      else in_room_q <= 32'(in_count) - 32'(in_pop) + 32'(in_room_q) <= 1;
    end

    gx_conv_rconv #(
      .InBytesLog (FlitLog),
      .OutBytesLog(PortLog),
      .KeyWidth   (IdWidth),
      .NumSlots   (TrackSlots),
      .Cam        (1'b1),
      .Depth      (TrackDepth),
      .PerSlot    (1'b0),
      .WalkEach   (1'b1),
      .LookStage  (1'b1),
      .Pack       (PortLog < FlitLog)
    ) u_rconv (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (req_drop),
      .burst_valid(burst_pend_q),
      .burst_ready(burst_ready),
      .burst_key  (burst_pend_ax_q.ax.id),
      .burst_addr (burst_pend_ax_q.ax.addr[11:0]),
      .burst_len  (burst_pend_ax_q.ax.len),
      .burst_size (burst_pend_ax_q.ax.size),
      .burst_type (burst_pend_ax_q.ax.burst),
      .burst_pack (burst_pend_ax_q.shape.pack),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_id      (in_front.id),
      .in_data    (in_front.data),
      .in_resp    (in_front.resp),
      .in_last    (in_front.last),
      .out_valid  (m_r_valid),
      .out_ready  (m_r_ready),
      .out_id     (m_r.id),
      .out_data   (m_r.data),
      .out_resp   (m_r.resp),
      .out_last   (m_r.last),
      .cut_key    ('0),
      .cut_take   (1'b0)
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

  // A mesh-clock port's buffers and readies
  if (!Async) begin : g_same_clock_checks
    // verilog_format: off
    ar_buffer_room : assert property (@(posedge clk) disable iff (!rst_n || !ep_rst)
        ar_fire |-> !g_same_clock.ar_full || m_ar_pop);

    aw_buffer_room : assert property (@(posedge clk) disable iff (!rst_n || !ep_rst)
        aw_fire |-> !g_same_clock.aw_full || m_aw_pop);

    w_buffer_room : assert property (@(posedge clk) disable iff (!rst_n || !ep_rst)
        w_fire && !completing |-> !g_same_clock.w_full || m_w_pop);

    // A request taken at the port reaches the initiator in the next cycle at
    // the earliest, and never from the port in its own cycle
    ar_not_through : assert property (@(posedge clk) disable iff (!rst_n || !ep_rst)
        axi_req.ar_valid |-> g_same_clock.ar_count != '0);

    // A port reset leaves an offered request in place until the mesh side
    // drops it
    ar_offer_held : assert property (@(posedge clk) disable iff (!rst_n)
        m_ar_valid && !m_ar_pop |=> m_ar_valid && $stable(m_ar));

    aw_offer_held : assert property (@(posedge clk) disable iff (!rst_n)
        m_aw_valid && !m_aw_pop |=> m_aw_valid && $stable(m_aw));

    w_offer_held : assert property (@(posedge clk) disable iff (!rst_n)
        m_w_valid && !m_w_pop |=> m_w_valid && $stable(m_w));

    // The mesh copies of the room registers agree with the port side's from
    // the first edge at which both domains were out of reset
    r_room_copy_agrees : assert property (@(posedge clk) disable iff (!rst_n || !ep_rst)
        $past(rst_n && ep_rst) |-> g_same_clock.r_room_mesh_q == up_r_ready);

    b_room_copy_agrees : assert property (@(posedge clk) disable iff (!rst_n || !ep_rst)
        $past(rst_n && ep_rst) |-> g_same_clock.b_room_mesh_q == up_b_ready);
    // verilog_format: on
  end

  // The read converter never refuses a burst, because its room is counted
  if (PortLog != FlitLog) begin : g_convert_checks
    // verilog_format: off
    burst_taken : assert property (@(posedge clk) disable iff (!rst_n || req_drop)
        g_convert.burst_pend_q |-> g_convert.burst_ready);

    burst_count_kept : assert property (@(posedge clk) disable iff (!rst_n || req_drop)
        g_convert.burst_done |-> g_convert.bursts_q != '0);

    r_in_room : assert property (@(posedge clk) disable iff (!rst_n)
        axi_rsp.r_valid && axi_req.r_ready |-> !g_convert.in_full || g_convert.in_pop);
    // verilog_format: on
  end
`endif

endmodule

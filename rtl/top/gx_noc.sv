// Guadix-NoC top: the router mesh, one tile per node and the configuration unit
//
// The mesh reset is synchronized here and drives the routers, the mesh side of
// every tile and the registers. A free-running timestamp counter on the mesh
// clock is shared by every tile, so heads stamped at one node can be compared
// with the count at another.
module gx_noc
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter type axi_req_t = gx_axi_pkg::gx_axi_req512_t,
  parameter type axi_rsp_t = gx_axi_pkg::gx_axi_rsp512_t,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg)
) (
  input  logic                    clk,
  input  logic                    rst_n,
  // initiator ports
  input  logic     [NumNodes-1:0] init_clk,
  input  logic     [NumNodes-1:0] init_rst_n,
  input  axi_req_t [NumNodes-1:0] init_req,
  output axi_rsp_t [NumNodes-1:0] init_rsp,
  // target ports
  input  logic     [NumNodes-1:0] tgt_clk,
  input  logic     [NumNodes-1:0] tgt_rst_n,
  output axi_req_t [NumNodes-1:0] tgt_req,
  input  axi_rsp_t [NumNodes-1:0] tgt_rsp,
  // APB4 slave
  input  logic                    apb_psel,
  input  logic                    apb_penable,
  input  logic                    apb_pwrite,
  input  logic     [        11:0] apb_paddr,
  input  logic     [        31:0] apb_pwdata,
  input  logic     [         3:0] apb_pstrb,
  input  logic     [         2:0] apb_pprot,
  output logic     [        31:0] apb_prdata,
  output logic                    apb_pready,
  output logic                    apb_pslverr,
  output logic                    irq
);

  localparam int unsigned PayloadWidth = gx_payload_width(Cfg);
  localparam int unsigned NumRegions = Cfg.NumRegions;

  // Flit-width bundles, laid out as gx_axi_pkg lays out its 256 and 128-bit ones
  typedef struct packed {
    logic [Cfg.FlitWidth-1:0]   data;
    logic [Cfg.FlitWidth/8-1:0] strb;
    logic                       last;
  } flit_w_t;

  typedef struct packed {
    logic [gx_axi_pkg::IdWidth-1:0] id;
    logic [Cfg.FlitWidth-1:0]       data;
    logic [1:0]                     resp;
    logic                           last;
  } flit_r_t;

  typedef struct packed {
    gx_axi_pkg::gx_axi_ax_t aw;
    logic                   aw_valid;
    flit_w_t                w;
    logic                   w_valid;
    logic                   b_ready;
    gx_axi_pkg::gx_axi_ax_t ar;
    logic                   ar_valid;
    logic                   r_ready;
  } flit_req_t;

  typedef struct packed {
    logic                  aw_ready;
    logic                  w_ready;
    logic                  b_valid;
    gx_axi_pkg::gx_axi_b_t b;
    logic                  ar_ready;
    logic                  r_valid;
    flit_r_t               r;
  } flit_rsp_t;

  // verilog_format: off
  localparam int unsigned PackageReqBits = (Cfg.FlitWidth == 256) ?
      $bits(gx_axi_pkg::gx_axi_req256_t) : $bits(gx_axi_pkg::gx_axi_req128_t);
  localparam int unsigned PackageRspBits = (Cfg.FlitWidth == 256) ?
      $bits(gx_axi_pkg::gx_axi_rsp256_t) : $bits(gx_axi_pkg::gx_axi_rsp128_t);
  // verilog_format: on

  if ($bits(flit_req_t) != PackageReqBits || $bits(flit_rsp_t) != PackageRspBits) begin : g_check
    $error("flit-width bundles differ from those of gx_axi_pkg");
  end

  // Mesh reset. It asserts at a clock edge as well, so that every mesh register
  // seen by a mesh-clock port changes just after an edge, as the port's own
  // registers do. The clear arcs from its output must be timed in one cycle.
  logic mesh_rst_n;

  gx_rst_sync #(
    .Stages    (2),
    .SyncAssert(1'b1)
  ) u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .sync_rst_n(mesh_rst_n)
  );

  // Mesh-wide timestamp
  logic [TimestampWidth-1:0] timestamp_q;

  always_ff @(posedge clk or negedge mesh_rst_n) begin
    if (!mesh_rst_n) begin
      timestamp_q <= '0;
    end else begin
      timestamp_q <= timestamp_q + 1'b1;
    end
  end

  // Configuration
  gx_region_t [        NumRegions-1:0]                     regions;
  logic       [          NumNodes-1:0][      NumPorts-1:0] anchor_en;
  logic       [AnchorTimeoutWidth-1:0]                     anchor_timeout;
  gx_err_t    [        2*NumNodes-1:0]                     err_events;
  logic       [          NumNodes-1:0][               1:0] err_unknown;
  logic       [          NumNodes-1:0]                     lat_valid;
  logic       [          NumNodes-1:0]                     lat_crit;
  logic       [          NumNodes-1:0]                     lat_response;
  logic       [          NumNodes-1:0][     NodeWidth-1:0] lat_source;
  logic       [          NumNodes-1:0][TimestampWidth-1:0] lat_cycles;

  // APB protection is accepted and ignored
  logic                                                    unused_pprot;
  assign unused_pprot = ^apb_pprot;

  // Regulator settings per initiator
  logic [NumNodes-1:0][ 3:0] qos_thresh;
  logic [NumNodes-1:0][10:0] qos_rate;
  logic [NumNodes-1:0][ 9:0] qos_depth;

  gx_cfg_regs #(
    .Cfg(Cfg)
  ) u_cfg (
    .clk           (clk),
    .rst_n         (mesh_rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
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

  // Anchor settings as the routers see them, re-registered once per node. The
  // reset values are those of ANCHOR_EN and ANCHOR_TIMEOUT, so the routers see
  // the configuration unit's values from the start of a reset.
  logic [          NumNodes-1:0][NumPorts-1:0] router_anchor_en;
  logic [AnchorTimeoutWidth-1:0]               router_anchor_timeout;

  always_ff @(posedge clk or negedge mesh_rst_n) begin
    if (!mesh_rst_n) begin
      router_anchor_en      <= '1;
      router_anchor_timeout <= AnchorTimeoutWidth'(AnchorTimeoutDefault);
    end else begin
      router_anchor_en      <= anchor_en;
      router_anchor_timeout <= anchor_timeout;
    end
  end

  // Mesh
  gx_flit_ctl_t [NumNodes-1:0]                   inj_ctl;
  logic         [NumNodes-1:0][PayloadWidth-1:0] inj_payload;
  gx_link_rev_t [NumNodes-1:0]                   inj_rev;
  gx_flit_ctl_t [NumNodes-1:0]                   ej_ctl;
  logic         [NumNodes-1:0][PayloadWidth-1:0] ej_payload;
  logic         [NumNodes-1:0][      NumVcs-1:0] ej_credit;

  gx_mesh #(
    .Cfg(Cfg)
  ) u_mesh (
    .clk           (clk),
    .rst_n         (mesh_rst_n),
    .inj_ctl       (inj_ctl),
    .inj_payload   (inj_payload),
    .inj_rev       (inj_rev),
    .ej_ctl        (ej_ctl),
    .ej_payload    (ej_payload),
    .ej_credit     (ej_credit),
    .anchor_en     (router_anchor_en),
    .anchor_timeout(router_anchor_timeout)
  );

  // Tiles
  for (genvar n = 0; n < NumNodes; n++) begin : g_tile
    gx_tile #(
      .Cfg       (Cfg),
      .Node      (n),
      .port_req_t(axi_req_t),
      .port_rsp_t(axi_rsp_t),
      .axi_req_t (flit_req_t),
      .axi_rsp_t (flit_rsp_t)
    ) u_tile (
      .clk            (clk),
      .rst_n          (mesh_rst_n),
      .init_clk       (init_clk[n]),
      .init_rst_n     (init_rst_n[n]),
      .init_req       (init_req[n]),
      .init_rsp       (init_rsp[n]),
      .tgt_clk        (tgt_clk[n]),
      .tgt_rst_n      (tgt_rst_n[n]),
      .tgt_req        (tgt_req[n]),
      .tgt_rsp        (tgt_rsp[n]),
      .inj_ctl        (inj_ctl[n]),
      .inj_payload    (inj_payload[n]),
      .inj_rev        (inj_rev[n]),
      .ej_ctl         (ej_ctl[n]),
      .ej_payload     (ej_payload[n]),
      .ej_credit      (ej_credit[n]),
      .regions        (regions),
      .qos_thresh     (qos_thresh[n]),
      .qos_rate       (qos_rate[n]),
      .qos_depth      (qos_depth[n]),
      .timestamp      (timestamp_q),
      .init_err       (err_events[n]),
      .tgt_err        (err_events[NumNodes+n]),
      .tgt_err_unknown(err_unknown[n]),
      .lat_valid      (lat_valid[n]),
      .lat_crit       (lat_crit[n]),
      .lat_response   (lat_response[n]),
      .lat_source     (lat_source[n]),
      .lat_cycles     (lat_cycles[n])
    );
  end

`ifndef SYNTHESIS
  // Outputs of the mesh domain are low from the second edge at which the input
  // is seen low, through the reset and the two cycles after it
  apb_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |=> (!apb_pready && !apb_pslverr && !irq) [* 3]);

  // verilog_format: off
  timestamp_counts : assert property (@(posedge clk) disable iff (!mesh_rst_n)
    $past(mesh_rst_n) |-> timestamp_q == $past(timestamp_q) + 1'b1);
  // verilog_format: on
`endif

endmodule

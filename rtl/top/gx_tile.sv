// One node of the network on chip besides its router
//
// The converters take the node's two AXI ports from their own clocks and the
// 512-bit bundles to the mesh clock and the flit width. The initiator with its
// reorder buffer and the target share the router's local port through the local
// link, and a probe on the local output reports network latency.
module gx_tile
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned Node = 0,
  // top-level bundles
  parameter type port_req_t = logic,
  parameter type port_rsp_t = logic,
  // flit-width bundles
  parameter type axi_req_t = logic,
  parameter type axi_rsp_t = logic,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned NumRegions = Cfg.NumRegions
) (
  input  logic                              clk,
  input  logic                              rst_n,
  // initiator port
  input  logic                              init_clk,
  input  logic                              init_rst_n,
  input  port_req_t                         init_req,
  output port_rsp_t                         init_rsp,
  // target port
  input  logic                              tgt_clk,
  input  logic                              tgt_rst_n,
  output port_req_t                         tgt_req,
  input  port_rsp_t                         tgt_rsp,
  // router local port
  output gx_flit_ctl_t                      inj_ctl,
  output logic         [  PayloadWidth-1:0] inj_payload,
  input  gx_link_rev_t                      inj_rev,
  input  gx_flit_ctl_t                      ej_ctl,
  input  logic         [  PayloadWidth-1:0] ej_payload,
  output logic         [        NumVcs-1:0] ej_credit,
  // configuration
  input  gx_region_t   [    NumRegions-1:0] regions,
  input  logic         [               3:0] qos_thresh,
  input  logic         [              10:0] qos_rate,
  input  logic         [               9:0] qos_depth,
  input  logic         [TimestampWidth-1:0] timestamp,
  output gx_err_t                           init_err,
  output gx_err_t                           tgt_err,
  output logic         [               1:0] tgt_err_unknown,
  output logic                              lat_valid,
  output logic                              lat_crit,
  output logic                              lat_response,
  output logic         [     NodeWidth-1:0] lat_source,
  output logic         [TimestampWidth-1:0] lat_cycles
);

  localparam int unsigned MyX = Node % Cfg.MeshX;
  localparam int unsigned MyY = Node / Cfg.MeshX;
  localparam gx_ep_width_e InitWidth = gx_ep_width_e'(Cfg.InitWidth[Node]);
  localparam gx_ep_width_e TgtWidth = gx_ep_width_e'(Cfg.TgtWidth[Node]);
  localparam bit InitAsync = Cfg.InitAsync[Node];
  localparam bit TgtAsync = Cfg.TgtAsync[Node];

  // A mesh-clock port runs its endpoint side on the mesh clock
  logic init_ep_clk;
  logic tgt_ep_clk;

  if (InitAsync) begin : g_init_async
    assign init_ep_clk = init_clk;
  end else begin : g_init_same
    logic unused_init_clk;
    assign unused_init_clk = init_clk;
    assign init_ep_clk     = clk;
  end

  if (TgtAsync) begin : g_tgt_async
    assign tgt_ep_clk = tgt_clk;
  end else begin : g_tgt_same
    logic unused_tgt_clk;
    assign unused_tgt_clk = tgt_clk;
    assign tgt_ep_clk     = clk;
  end

  // Settings of this node, re-registered beside their users. The reset
  // values are those of the register map.
  gx_region_t [NumRegions-1:0] node_regions;
  logic       [           3:0] node_qos_thresh;
  logic       [          10:0] node_qos_rate;
  logic       [           9:0] node_qos_depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_regions    <= '0;
      node_qos_thresh <= 4'd15;
      node_qos_rate   <= '0;
      node_qos_depth  <= 10'd18;
    end else begin
      node_regions    <= regions;
      node_qos_thresh <= qos_thresh;
      node_qos_rate   <= qos_rate;
      node_qos_depth  <= qos_depth;
    end
  end

  // Initiator converter
  axi_req_t init_axi_req;
  axi_rsp_t init_axi_rsp;
  logic     init_in_reset;
  logic     init_hold;

  gx_conv_init #(
    .Cfg       (Cfg),
    .Width     (InitWidth),
    .Async     (InitAsync),
    .port_req_t(port_req_t),
    .port_rsp_t(port_rsp_t),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t)
  ) u_conv_init (
    .ep_clk     (init_ep_clk),
    .ep_rst_n   (init_rst_n),
    .clk        (clk),
    .rst_n      (rst_n),
    .port_req   (init_req),
    .port_rsp   (init_rsp),
    .axi_req    (init_axi_req),
    .axi_rsp    (init_axi_rsp),
    .ep_in_reset(init_in_reset),
    .ep_hold    (init_hold)
  );

  // Initiator and reorder buffer
  logic                                                  rd_req_valid;
  logic                                                  rd_req_ready;
  logic         [  LocalIdWidth-1:0]                     rd_req_id;
  logic                                                  rd_req_crit;
  logic                                                  rd_req_first;
  logic                                                  rd_req_last;
  logic                                                  rd_req_decerr;
  logic         [               9:0]                     rd_req_beats_m1;
  logic         [      TagWidth-1:0]                     rd_req_tag;
  logic                                                  rd_room;
  logic                                                  rd_fast_valid;
  logic                                                  rd_fast_crit;
  logic         [  LocalIdWidth-1:0]                     rd_fast_id;
  logic                                                  rd_fast_last;
  logic         [               9:0]                     rd_fast_beats_m1;
  logic                                                  rd_grant_possible;
  logic                                                  wr_req_valid;
  logic                                                  wr_req_ready;
  logic         [  LocalIdWidth-1:0]                     wr_req_id;
  logic                                                  wr_req_crit;
  logic                                                  wr_req_decerr;
  logic         [      TagWidth-1:0]                     wr_req_tag;
  logic         [    Cfg.NumIds-1:0][Cfg.AxiIdWidth-1:0] r_id_table;
  logic         [    Cfg.NumIds-1:0][Cfg.AxiIdWidth-1:0] b_id_table;
  logic                                                  r_valid;
  logic                                                  r_ready;
  logic         [  LocalIdWidth-1:0]                     r_id;
  logic         [Cfg.AxiIdWidth-1:0]                     r_axi_id;
  logic         [ Cfg.FlitWidth-1:0]                     r_data;
  logic         [               1:0]                     r_resp;
  logic                                                  r_last;
  logic                                                  b_valid;
  logic                                                  b_ready;
  logic         [  LocalIdWidth-1:0]                     b_id;
  logic         [Cfg.AxiIdWidth-1:0]                     b_axi_id;
  logic         [               1:0]                     b_resp;
  logic         [               1:0]                     init_inj_valid;
  gx_flit_ctl_t [               1:0]                     init_inj_ctl;
  logic         [               1:0][  PayloadWidth-1:0] init_inj_payload;
  logic         [               1:0]                     init_inj_ready;
  gx_flit_ctl_t                                          rob_rsp_ctl;
  logic         [  PayloadWidth-1:0]                     rob_rsp_payload;
  logic         [        NumVcs-1:0]                     rob_rsp_credit;

  gx_initiator #(
    .Cfg      (Cfg),
    .MyX      (MyX),
    .MyY      (MyY),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_initiator (
    .clk              (clk),
    .rst_n            (rst_n),
    .axi_req          (init_axi_req),
    .axi_rsp          (init_axi_rsp),
    .ep_in_reset      (init_in_reset),
    .ep_hold          (init_hold),
    .regions          (node_regions),
    .qos_thresh       (node_qos_thresh),
    .qos_rate         (node_qos_rate),
    .qos_depth        (node_qos_depth),
    .timestamp        (timestamp),
    .rd_req_valid     (rd_req_valid),
    .rd_req_ready     (rd_req_ready),
    .rd_req_id        (rd_req_id),
    .rd_req_crit      (rd_req_crit),
    .rd_req_first     (rd_req_first),
    .rd_req_last      (rd_req_last),
    .rd_req_decerr    (rd_req_decerr),
    .rd_req_beats_m1  (rd_req_beats_m1),
    .rd_req_tag       (rd_req_tag),
    .rd_room          (rd_room),
    .rd_fast_valid    (rd_fast_valid),
    .rd_fast_crit     (rd_fast_crit),
    .rd_fast_id       (rd_fast_id),
    .rd_fast_last     (rd_fast_last),
    .rd_fast_beats_m1 (rd_fast_beats_m1),
    .rd_grant_possible(rd_grant_possible),
    .wr_req_valid     (wr_req_valid),
    .wr_req_ready     (wr_req_ready),
    .wr_req_id        (wr_req_id),
    .wr_req_crit      (wr_req_crit),
    .wr_req_decerr    (wr_req_decerr),
    .wr_req_tag       (wr_req_tag),
    .r_id_table       (r_id_table),
    .b_id_table       (b_id_table),
    .r_valid          (r_valid),
    .r_ready          (r_ready),
    .r_id             (r_id),
    .r_axi_id         (r_axi_id),
    .r_data           (r_data),
    .r_resp           (r_resp),
    .r_last           (r_last),
    .b_valid          (b_valid),
    .b_ready          (b_ready),
    .b_id             (b_id),
    .b_axi_id         (b_axi_id),
    .b_resp           (b_resp),
    .inj_valid        (init_inj_valid),
    .inj_ctl          (init_inj_ctl),
    .inj_payload      (init_inj_payload),
    .inj_ready        (init_inj_ready),
    .err              (init_err)
  );

  gx_rob #(
    .Cfg(Cfg)
  ) u_rob (
    .clk              (clk),
    .rst_n            (rst_n),
    .rd_req_valid     (rd_req_valid),
    .rd_req_ready     (rd_req_ready),
    .rd_req_id        (rd_req_id),
    .rd_req_crit      (rd_req_crit),
    .rd_req_first     (rd_req_first),
    .rd_req_last      (rd_req_last),
    .rd_req_decerr    (rd_req_decerr),
    .rd_req_beats_m1  (rd_req_beats_m1),
    .rd_req_tag       (rd_req_tag),
    .rd_room          (rd_room),
    .rd_fast_valid    (rd_fast_valid),
    .rd_fast_crit     (rd_fast_crit),
    .rd_fast_id       (rd_fast_id),
    .rd_fast_last     (rd_fast_last),
    .rd_fast_beats_m1 (rd_fast_beats_m1),
    .rd_grant_possible(rd_grant_possible),
    .wr_req_valid     (wr_req_valid),
    .wr_req_ready     (wr_req_ready),
    .wr_req_id        (wr_req_id),
    .wr_req_crit      (wr_req_crit),
    .wr_req_decerr    (wr_req_decerr),
    .wr_req_tag       (wr_req_tag),
    .r_id_table       (r_id_table),
    .b_id_table       (b_id_table),
    .rsp_ctl          (rob_rsp_ctl),
    .rsp_payload      (rob_rsp_payload),
    .rsp_credit       (rob_rsp_credit),
    .r_valid          (r_valid),
    .r_ready          (r_ready),
    .r_id             (r_id),
    .r_axi_id         (r_axi_id),
    .r_data           (r_data),
    .r_resp           (r_resp),
    .r_last           (r_last),
    .b_valid          (b_valid),
    .b_ready          (b_ready),
    .b_id             (b_id),
    .b_axi_id         (b_axi_id),
    .b_resp           (b_resp)
  );

  // Target converter. It answers for a subordinate in reset by itself and
  // marks those answers. Interface step: the target still presents AR and AW
  // in network beats, so the converter rewrites them for a narrow port
  // (PortBeats clear) and takes the network AxSIZE from them.
  axi_req_t tgt_axi_req;
  axi_rsp_t tgt_axi_rsp;
  logic     tgt_in_reset;
  logic     tgt_r_made;
  logic     tgt_b_made;
  logic     tgt_ar_room;
  logic     tgt_aw_room;
  logic     tgt_port_lost;
  logic     tgt_ar_loaded;
  logic     tgt_aw_loaded;
  logic     tgt_w_owed;

  gx_axi_pkg::gx_axi_ax_t tgt_ar_loaded_ax;
  gx_axi_pkg::gx_axi_ax_t tgt_aw_loaded_ax;

  gx_conv_tgt #(
    .Cfg       (Cfg),
    .Width     (TgtWidth),
    .Async     (TgtAsync),
    .PortBeats (1'b0),
    .port_req_t(port_req_t),
    .port_rsp_t(port_rsp_t),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t)
  ) u_conv_tgt (
    .ep_clk      (tgt_ep_clk),
    .ep_rst_n    (tgt_rst_n),
    .clk         (clk),
    .rst_n       (rst_n),
    .port_req    (tgt_req),
    .port_rsp    (tgt_rsp),
    .axi_req     (tgt_axi_req),
    .axi_rsp     (tgt_axi_rsp),
    .ar_beat_size(tgt_axi_req.ar.size),
    .aw_beat_size(tgt_axi_req.aw.size),
    .ar_room     (tgt_ar_room),
    .aw_room     (tgt_aw_room),
    .ep_in_reset (tgt_in_reset),
    .r_made      (tgt_r_made),
    .b_made      (tgt_b_made),
    .ar_loaded   (tgt_ar_loaded),
    .ar_loaded_ax(tgt_ar_loaded_ax),
    .aw_loaded   (tgt_aw_loaded),
    .aw_loaded_ax(tgt_aw_loaded_ax),
    .w_owed      (tgt_w_owed),
    .port_lost   (tgt_port_lost)
  );

  // Target
  gx_flit_ctl_t                                      tgt_ej_ctl;
  logic         [PayloadWidth-1:0]                   tgt_ej_payload;
  logic         [      NumVcs-1:0]                   tgt_ej_credit;
  logic         [             1:0]                   tgt_inj_valid;
  gx_flit_ctl_t [             1:0]                   tgt_inj_ctl;
  logic         [             1:0][PayloadWidth-1:0] tgt_inj_payload;
  logic         [             1:0]                   tgt_inj_ready;

  gx_target #(
    .Cfg      (Cfg),
    .MyX      (MyX),
    .MyY      (MyY),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_target (
    .clk         (clk),
    .rst_n       (rst_n),
    .ej_ctl      (tgt_ej_ctl),
    .ej_payload  (tgt_ej_payload),
    .ej_credit   (tgt_ej_credit),
    .axi_req     (tgt_axi_req),
    .axi_rsp     (tgt_axi_rsp),
    .r_made      (tgt_r_made),
    .b_made      (tgt_b_made),
    .ep_in_reset (tgt_in_reset),
    .port_lost   (tgt_port_lost),
    .ar_room     (tgt_ar_room),
    .aw_room     (tgt_aw_room),
    .ar_loaded   (tgt_ar_loaded),
    .ar_loaded_ax(tgt_ar_loaded_ax),
    .aw_loaded   (tgt_aw_loaded),
    .aw_loaded_ax(tgt_aw_loaded_ax),
    .w_owed      (tgt_w_owed),
    .timestamp   (timestamp),
    .inj_valid   (tgt_inj_valid),
    .inj_ctl     (tgt_inj_ctl),
    .inj_payload (tgt_inj_payload),
    .inj_ready   (tgt_inj_ready),
    .err         (tgt_err),
    .err_unknown (tgt_err_unknown)
  );

  // Local link
  gx_local_link #(
    .Cfg(Cfg)
  ) u_local_link (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_inj_valid  (init_inj_valid),
    .init_inj_ctl    (init_inj_ctl),
    .init_inj_payload(init_inj_payload),
    .init_inj_ready  (init_inj_ready),
    .tgt_inj_valid   (tgt_inj_valid),
    .tgt_inj_ctl     (tgt_inj_ctl),
    .tgt_inj_payload (tgt_inj_payload),
    .tgt_inj_ready   (tgt_inj_ready),
    .link_inj_ctl    (inj_ctl),
    .link_inj_payload(inj_payload),
    .link_inj_rev    (inj_rev),
    .link_ej_ctl     (ej_ctl),
    .link_ej_payload (ej_payload),
    .link_ej_credit  (ej_credit),
    .tgt_ej_ctl      (tgt_ej_ctl),
    .tgt_ej_payload  (tgt_ej_payload),
    .tgt_ej_credit   (tgt_ej_credit),
    .rob_rsp_ctl     (rob_rsp_ctl),
    .rob_rsp_payload (rob_rsp_payload),
    .rob_rsp_credit  (rob_rsp_credit)
  );

  // Latency probe
  gx_cfg_lat #(
    .Cfg(Cfg)
  ) u_lat (
    .clk         (clk),
    .rst_n       (rst_n),
    .timestamp   (timestamp),
    .ej_ctl      (ej_ctl),
    .ej_head     (gx_head_t'(ej_payload[HeadWidth-1:0])),
    .lat_valid   (lat_valid),
    .lat_crit    (lat_crit),
    .lat_response(lat_response),
    .lat_source  (lat_source),
    .lat_cycles  (lat_cycles)
  );

`ifndef SYNTHESIS
  // Error events name their own node
  init_err_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_err.valid |-> init_err.node == NodeWidth'(Node));

  tgt_err_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgt_err.valid |-> tgt_err.node == NodeWidth'(Node));

  // Each side returns credits only for the VCs it is given
  credits_on_own_vcs :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgt_ej_credit[VcRespBulk:VcRespCrit] == '0 && rob_rsp_credit[VcReqBulk:VcReqCrit] == '0);
`endif

endmodule

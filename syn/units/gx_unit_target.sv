// Layout top of the target of node 3 of the large build
module gx_unit_target
  import gx_pkg::*;
  import gx_axi_pkg::*;
#(
    localparam gx_cfg_t Cfg = GxCfgLarge,
    localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  gx_flit_ctl_t                                          ej_ctl,
    input  logic           [  PayloadWidth-1:0]                   ej_payload,
    output logic           [        NumVcs-1:0]                   ej_credit,
    output gx_axi_req256_t                                        axi_req,
    input  gx_axi_rsp256_t                                        axi_rsp,
    input  logic                                                  r_made,
    input  logic                                                  b_made,
    input  logic                                                  ep_in_reset,
    input  logic                                                  ar_room,
    input  logic                                                  aw_room,
    input  logic                                                  port_lost,
    output logic                                                  ar_loaded,
    output gx_axi_ax_t                                            ar_loaded_ax,
    output logic                                                  aw_loaded,
    output gx_axi_ax_t                                            aw_loaded_ax,
    output logic                                                  w_owed,
    input  logic           [TimestampWidth-1:0]                   timestamp,
    output logic           [               1:0]                   inj_valid,
    output gx_flit_ctl_t   [               1:0]                   inj_ctl,
    output logic           [               1:0][PayloadWidth-1:0] inj_payload,
    input  logic           [               1:0]                   inj_ready,
    output gx_err_t                                               err,
    output logic           [               1:0]                   err_unknown
);

  gx_target #(
      .Cfg      (Cfg),
      .MyX      (3),
      .MyY      (0),
      .axi_req_t(gx_axi_req256_t),
      .axi_rsp_t(gx_axi_rsp256_t)
  ) u_target (
      .clk         (clk),
      .rst_n       (rst_n),
      .ej_ctl      (ej_ctl),
      .ej_payload  (ej_payload),
      .ej_credit   (ej_credit),
      .axi_req     (axi_req),
      .axi_rsp     (axi_rsp),
      .r_made      (r_made),
      .b_made      (b_made),
      .ep_in_reset (ep_in_reset),
      .ar_room     (ar_room),
      .aw_room     (aw_room),
      .port_lost   (port_lost),
      .ar_loaded   (ar_loaded),
      .ar_loaded_ax(ar_loaded_ax),
      .aw_loaded   (aw_loaded),
      .aw_loaded_ax(aw_loaded_ax),
      .w_owed      (w_owed),
      .timestamp   (timestamp),
      .inj_valid   (inj_valid),
      .inj_ctl     (inj_ctl),
      .inj_payload (inj_payload),
      .inj_ready   (inj_ready),
      .err         (err),
      .err_unknown (err_unknown)
  );

endmodule

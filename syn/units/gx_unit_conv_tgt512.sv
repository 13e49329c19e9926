// Layout top of the target converter of a 512-bit subordinate on its own clock
module gx_unit_conv_tgt512
  import gx_pkg::*;
  import gx_axi_pkg::*;
(
    input  logic                 ep_clk,
    input  logic                 ep_rst_n,
    input  logic                 clk,
    input  logic                 rst_n,
    output gx_axi_req512_t       port_req,
    input  gx_axi_rsp512_t       port_rsp,
    input  gx_axi_req256_t       axi_req,
    output gx_axi_rsp256_t       axi_rsp,
    input  logic           [2:0] ar_beat_size,
    input  logic           [2:0] aw_beat_size,
    output logic                 ar_room,
    output logic                 aw_room,
    output logic                 ep_in_reset,
    output logic                 r_made,
    output logic                 b_made,
    input  logic                 ar_loaded,
    input  gx_axi_ax_t           ar_loaded_ax,
    input  logic                 aw_loaded,
    input  gx_axi_ax_t           aw_loaded_ax,
    input  logic                 w_owed,
    output logic                 port_lost
);

  gx_conv_tgt #(
      .Cfg       (GxCfgLarge),
      .Width     (EpWidth512),
      .Async     (1'b1),
      .port_req_t(gx_axi_req512_t),
      .port_rsp_t(gx_axi_rsp512_t),
      .axi_req_t (gx_axi_req256_t),
      .axi_rsp_t (gx_axi_rsp256_t)
  ) u_conv_tgt (
      .ep_clk      (ep_clk),
      .ep_rst_n    (ep_rst_n),
      .clk         (clk),
      .rst_n       (rst_n),
      .port_req    (port_req),
      .port_rsp    (port_rsp),
      .axi_req     (axi_req),
      .axi_rsp     (axi_rsp),
      .ar_beat_size(ar_beat_size),
      .aw_beat_size(aw_beat_size),
      .ar_room     (ar_room),
      .aw_room     (aw_room),
      .ep_in_reset (ep_in_reset),
      .r_made      (r_made),
      .b_made      (b_made),
      .ar_loaded   (ar_loaded),
      .ar_loaded_ax(ar_loaded_ax),
      .aw_loaded   (aw_loaded),
      .aw_loaded_ax(aw_loaded_ax),
      .w_owed      (w_owed),
      .port_lost   (port_lost)
  );

endmodule

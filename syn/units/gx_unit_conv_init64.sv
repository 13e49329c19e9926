// Layout top of the initiator converter of a 64-bit manager on its own clock
module gx_unit_conv_init64
  import gx_pkg::*;
  import gx_axi_pkg::*;
(
    input  logic           ep_clk,
    input  logic           ep_rst_n,
    input  logic           clk,
    input  logic           rst_n,
    input  gx_axi_req512_t port_req,
    output gx_axi_rsp512_t port_rsp,
    output gx_axi_req256_t axi_req,
    input  gx_axi_rsp256_t axi_rsp,
    output logic           ep_in_reset,
    input  logic           ep_hold
);

  gx_conv_init #(
      .Cfg       (GxCfgLarge),
      .Width     (EpWidth64),
      .Async     (1'b1),
      .port_req_t(gx_axi_req512_t),
      .port_rsp_t(gx_axi_rsp512_t),
      .axi_req_t (gx_axi_req256_t),
      .axi_rsp_t (gx_axi_rsp256_t)
  ) u_conv_init (
      .ep_clk     (ep_clk),
      .ep_rst_n   (ep_rst_n),
      .clk        (clk),
      .rst_n      (rst_n),
      .port_req   (port_req),
      .port_rsp   (port_rsp),
      .axi_req    (axi_req),
      .axi_rsp    (axi_rsp),
      .ep_in_reset(ep_in_reset),
      .ep_hold    (ep_hold)
  );

endmodule

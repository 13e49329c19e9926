// ARREADY of the initiator converter is low while the raw port reset is asserted
module gx_conv_init_ar_ready #(
  parameter bit Async = 1'b0
) (
  input logic                       ep_clk,
  input logic                       ep_rst_n,
  input logic                       clk,
  input logic                       rst_n,
  input gx_axi_pkg::gx_axi_req512_t port_req,
  input gx_axi_pkg::gx_axi_rsp128_t axi_rsp,
  input logic                       ep_hold
);

  gx_axi_pkg::gx_axi_rsp512_t port_rsp;
  gx_axi_pkg::gx_axi_req128_t axi_req;
  logic                       ep_in_reset;

  gx_conv_init #(
    .Async(Async)
  ) u_conv (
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

  always_comb begin
    if (!ep_rst_n) a_ar_ready_low_in_reset : assert (!u_conv.ep_ar_ready);
  end

endmodule

// Layout top of the router of node 5, an inner node of the large build
module gx_unit_router
  import gx_pkg::*;
#(
    localparam gx_cfg_t Cfg = GxCfgLarge,
    localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  gx_flit_ctl_t [          NumPorts-1:0]                   in_ctl,
    input  logic         [          NumPorts-1:0][PayloadWidth-1:0] in_payload,
    output gx_link_rev_t [          NumPorts-1:0]                   in_rev,
    output gx_flit_ctl_t [          NumPorts-1:0]                   out_ctl,
    output logic         [          NumPorts-1:0][PayloadWidth-1:0] out_payload,
    input  gx_link_rev_t [          NumPorts-1:0]                   out_rev,
    input  logic         [          NumPorts-1:0]                   anchor_en,
    input  logic         [AnchorTimeoutWidth-1:0]                   anchor_timeout
);

  gx_router #(
      .Cfg(Cfg),
      .MyX(1),
      .MyY(1)
  ) u_router (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_ctl        (in_ctl),
      .in_payload    (in_payload),
      .in_rev        (in_rev),
      .out_ctl       (out_ctl),
      .out_payload   (out_payload),
      .out_rev       (out_rev),
      .anchor_en     (anchor_en),
      .anchor_timeout(anchor_timeout)
  );

endmodule

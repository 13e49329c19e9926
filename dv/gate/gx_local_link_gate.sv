// Local link of the gate-level run: the routed netlist of the large build
module gx_local_link
  import gx_pkg::*;
#(
    parameter gx_cfg_t Cfg = GxCfgSmall,
    localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic         [             1:0]                   init_inj_valid,
    input  gx_flit_ctl_t [             1:0]                   init_inj_ctl,
    input  logic         [             1:0][PayloadWidth-1:0] init_inj_payload,
    output logic         [             1:0]                   init_inj_ready,
    input  logic         [             1:0]                   tgt_inj_valid,
    input  gx_flit_ctl_t [             1:0]                   tgt_inj_ctl,
    input  logic         [             1:0][PayloadWidth-1:0] tgt_inj_payload,
    output logic         [             1:0]                   tgt_inj_ready,
    output gx_flit_ctl_t                                      link_inj_ctl,
    output logic         [PayloadWidth-1:0]                   link_inj_payload,
    input  gx_link_rev_t                                      link_inj_rev,
    input  gx_flit_ctl_t                                      link_ej_ctl,
    input  logic         [PayloadWidth-1:0]                   link_ej_payload,
    output logic         [      NumVcs-1:0]                   link_ej_credit,
    output gx_flit_ctl_t                                      tgt_ej_ctl,
    output logic         [PayloadWidth-1:0]                   tgt_ej_payload,
    input  logic         [      NumVcs-1:0]                   tgt_ej_credit,
    output gx_flit_ctl_t                                      rob_rsp_ctl,
    output logic         [PayloadWidth-1:0]                   rob_rsp_payload,
    input  logic         [      NumVcs-1:0]                   rob_rsp_credit
);

  if (Cfg != GxCfgLarge) begin : g_wrong_build
    $fatal(1, "the routed local link netlist is of the large build only");
  end

  gx_unit_local_link u_netlist (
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
      .link_inj_ctl    (link_inj_ctl),
      .link_inj_payload(link_inj_payload),
      .link_inj_rev    (link_inj_rev),
      .link_ej_ctl     (link_ej_ctl),
      .link_ej_payload (link_ej_payload),
      .link_ej_credit  (link_ej_credit),
      .tgt_ej_ctl      (tgt_ej_ctl),
      .tgt_ej_payload  (tgt_ej_payload),
      .tgt_ej_credit   (tgt_ej_credit),
      .rob_rsp_ctl     (rob_rsp_ctl),
      .rob_rsp_payload (rob_rsp_payload),
      .rob_rsp_credit  (rob_rsp_credit)
  );

  gx_gate_known #(
      .Width(4 + 3 * $bits(gx_flit_ctl_t) + NumVcs)
  ) u_control_known (
      .clk(clk),
      .rst_n(rst_n),
      .valid(1'b1),
      .value({init_inj_ready, tgt_inj_ready, link_inj_ctl, link_ej_credit, tgt_ej_ctl, rob_rsp_ctl})
  );

  gx_gate_known #(
      .Width(PayloadWidth)
  ) u_link_known (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(link_inj_ctl.valid === 1'b1),
      .value(link_inj_payload)
  );

  gx_gate_known #(
      .Width(PayloadWidth)
  ) u_target_known (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tgt_ej_ctl.valid === 1'b1),
      .value(tgt_ej_payload)
  );

  gx_gate_known #(
      .Width(PayloadWidth)
  ) u_rob_known (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rob_rsp_ctl.valid === 1'b1),
      .value(rob_rsp_payload)
  );

endmodule

// Layout top of the reorder buffer of the large build
module gx_unit_rob
  import gx_pkg::*;
#(
    localparam gx_cfg_t Cfg = GxCfgLarge,
    localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             rd_req_valid,
    output logic                             rd_req_ready,
    input  logic         [ LocalIdWidth-1:0] rd_req_id,
    input  logic                             rd_req_crit,
    input  logic                             rd_req_first,
    input  logic                             rd_req_last,
    input  logic                             rd_req_decerr,
    input  logic         [              9:0] rd_req_beats_m1,
    output logic         [     TagWidth-1:0] rd_req_tag,
    input  logic                             wr_req_valid,
    output logic                             wr_req_ready,
    input  logic         [ LocalIdWidth-1:0] wr_req_id,
    input  logic                             wr_req_crit,
    input  logic                             wr_req_decerr,
    output logic         [     TagWidth-1:0] wr_req_tag,
    input  gx_flit_ctl_t                     rsp_ctl,
    input  logic         [ PayloadWidth-1:0] rsp_payload,
    output logic         [       NumVcs-1:0] rsp_credit,
    output logic                             r_valid,
    input  logic                             r_ready,
    output logic         [ LocalIdWidth-1:0] r_id,
    output logic         [Cfg.FlitWidth-1:0] r_data,
    output logic         [              1:0] r_resp,
    output logic                             r_last,
    output logic                             b_valid,
    input  logic                             b_ready,
    output logic         [ LocalIdWidth-1:0] b_id,
    output logic         [              1:0] b_resp
);

  gx_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req_id      (rd_req_id),
      .rd_req_crit    (rd_req_crit),
      .rd_req_first   (rd_req_first),
      .rd_req_last    (rd_req_last),
      .rd_req_decerr  (rd_req_decerr),
      .rd_req_beats_m1(rd_req_beats_m1),
      .rd_req_tag     (rd_req_tag),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req_id      (wr_req_id),
      .wr_req_crit    (wr_req_crit),
      .wr_req_decerr  (wr_req_decerr),
      .wr_req_tag     (wr_req_tag),
      .rsp_ctl        (rsp_ctl),
      .rsp_payload    (rsp_payload),
      .rsp_credit     (rsp_credit),
      .r_valid        (r_valid),
      .r_ready        (r_ready),
      .r_id           (r_id),
      .r_data         (r_data),
      .r_resp         (r_resp),
      .r_last         (r_last),
      .b_valid        (b_valid),
      .b_ready        (b_ready),
      .b_id           (b_id),
      .b_resp         (b_resp)
  );

endmodule

// Lint and elaboration top of the whole design, large build unless GX_SMALL is defined
module gx_lint_noc
  import gx_pkg::*;
  import gx_axi_pkg::*;
#(
`ifdef GX_SMALL
  localparam gx_cfg_t Cfg = GxCfgSmall,
`else
  localparam gx_cfg_t Cfg = GxCfgLarge,
`endif
  localparam int unsigned NumNodes = gx_num_nodes(Cfg)
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic           [NumNodes-1:0] init_clk,
  input  logic           [NumNodes-1:0] init_rst_n,
  input  gx_axi_req512_t [NumNodes-1:0] init_req,
  output gx_axi_rsp512_t [NumNodes-1:0] init_rsp,
  input  logic           [NumNodes-1:0] tgt_clk,
  input  logic           [NumNodes-1:0] tgt_rst_n,
  output gx_axi_req512_t [NumNodes-1:0] tgt_req,
  input  gx_axi_rsp512_t [NumNodes-1:0] tgt_rsp,
  input  logic                          apb_psel,
  input  logic                          apb_penable,
  input  logic                          apb_pwrite,
  input  logic           [        11:0] apb_paddr,
  input  logic           [        31:0] apb_pwdata,
  input  logic           [         3:0] apb_pstrb,
  input  logic           [         2:0] apb_pprot,
  output logic           [        31:0] apb_prdata,
  output logic                          apb_pready,
  output logic                          apb_pslverr,
  output logic                          irq
);

  gx_noc #(
    .Cfg      (Cfg),
    .axi_req_t(gx_axi_req512_t),
    .axi_rsp_t(gx_axi_rsp512_t)
  ) u_noc (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_clk   (init_clk),
    .init_rst_n (init_rst_n),
    .init_req   (init_req),
    .init_rsp   (init_rsp),
    .tgt_clk    (tgt_clk),
    .tgt_rst_n  (tgt_rst_n),
    .tgt_req    (tgt_req),
    .tgt_rsp    (tgt_rsp),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pprot  (apb_pprot),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq        (irq)
  );

endmodule

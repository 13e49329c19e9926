// gx_noc of the gate-level run: the synthesized netlist behind the ports of the RTL top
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
  input  logic     [NumNodes-1:0] init_clk,
  input  logic     [NumNodes-1:0] init_rst_n,
  input  axi_req_t [NumNodes-1:0] init_req,
  output axi_rsp_t [NumNodes-1:0] init_rsp,
  input  logic     [NumNodes-1:0] tgt_clk,
  input  logic     [NumNodes-1:0] tgt_rst_n,
  output axi_req_t [NumNodes-1:0] tgt_req,
  input  axi_rsp_t [NumNodes-1:0] tgt_rsp,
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

  // The netlist is synthesized for one build, with 512-bit bundles at the ports
`ifdef GX_LARGE
  localparam gx_cfg_t NetlistCfg = GxCfgLarge;
`else
  localparam gx_cfg_t NetlistCfg = GxCfgSmall;
`endif

  if (Cfg != NetlistCfg || $bits(axi_req_t) != $bits(gx_axi_pkg::gx_axi_req512_t)
      || $bits(axi_rsp_t) != $bits(gx_axi_pkg::gx_axi_rsp512_t)) begin : g_wrong_build
    $fatal(1, "the netlist is of another build than the testbench asks for");
  end

  gx_lint_noc u_netlist (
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

  initial $display("gate: gx_noc runs the synthesized netlist of the %s build",
                   Cfg == GxCfgLarge ? "large" : "small");

endmodule

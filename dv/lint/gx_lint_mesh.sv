// Lint and elaboration top of the mesh, large build unless GX_SMALL is defined
module gx_lint_mesh
  import gx_pkg::*;
#(
`ifdef GX_SMALL
  localparam gx_cfg_t Cfg = GxCfgSmall,
`else
  localparam gx_cfg_t Cfg = GxCfgLarge,
`endif
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                                                    clk,
  input  logic                                                    rst_n,
  input  gx_flit_ctl_t [          NumNodes-1:0]                   inj_ctl,
  input  logic         [          NumNodes-1:0][PayloadWidth-1:0] inj_payload,
  output gx_link_rev_t [          NumNodes-1:0]                   inj_rev,
  output gx_flit_ctl_t [          NumNodes-1:0]                   ej_ctl,
  output logic         [          NumNodes-1:0][PayloadWidth-1:0] ej_payload,
  input  logic         [          NumNodes-1:0][      NumVcs-1:0] ej_credit,
  input  logic         [          NumNodes-1:0][    NumPorts-1:0] anchor_en,
  input  logic         [AnchorTimeoutWidth-1:0]                   anchor_timeout
);

  gx_mesh #(
    .Cfg(Cfg)
  ) u_mesh (
    .clk           (clk),
    .rst_n         (rst_n),
    .inj_ctl       (inj_ctl),
    .inj_payload   (inj_payload),
    .inj_rev       (inj_rev),
    .ej_ctl        (ej_ctl),
    .ej_payload    (ej_payload),
    .ej_credit     (ej_credit),
    .anchor_en     (anchor_en),
    .anchor_timeout(anchor_timeout)
  );

endmodule

// Router of the gate-level run: the routed netlist at node 5 of the large build,
// the RTL (renamed gx_router_rtl) at every other node
module gx_router
  import gx_pkg::*;
#(
    parameter gx_cfg_t Cfg = GxCfgSmall,
    parameter int unsigned MyX = 0,
    parameter int unsigned MyY = 0,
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

  localparam bit UseNetlist = Cfg == GxCfgLarge && MyX == 1 && MyY == 1;

  // Names that the mesh's link monitors reach into. The netlist keeps none of
  // them, so at its node they are taken from the ports, which is exact with no
  // link stage, and the anchors are not seen.
  gx_flit_ctl_t [NumPorts-1:0] xbar_ctl;

  if (1'b1) begin : u_allocator
    logic [NumPorts-1:0][NumVcs-1:0] anchored;

    if (UseNetlist) begin : g_unseen
      assign anchored = '0;
    end else begin : g_seen
      assign anchored = g_rtl.u_rtl.u_allocator.anchored;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_out
    if (1'b1) begin : u_output_unit
      gx_link_rev_t link_rev;

      if (UseNetlist) begin : g_port
        assign link_rev = out_rev[port];
      end else begin : g_inside
        assign link_rev = g_rtl.u_rtl.g_out[port].u_output_unit.link_rev;
      end
    end
  end

  if (UseNetlist) begin : g_netlist
    if (Cfg.LinkStages != 0) begin : g_wrong_stages
      $fatal(1, "the link monitors at the netlist's node need links without stages");
    end

    assign xbar_ctl = out_ctl;

    gx_unit_router u_netlist (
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

    gx_gate_known #(
        .Width(NumPorts * ($bits(gx_link_rev_t) + $bits(gx_flit_ctl_t)))
    ) u_control_known (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(1'b1),
        .value({in_rev, out_ctl})
    );

    for (genvar port = 0; port < NumPorts; port++) begin : g_payload_known
      gx_gate_known #(
          .Width(PayloadWidth)
      ) u_known (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(out_ctl[port].valid === 1'b1),
          .value(out_payload[port])
      );
    end

    initial $display("gate: node (%0d, %0d) runs the router netlist", MyX, MyY);
  end else begin : g_rtl
    assign xbar_ctl = u_rtl.xbar_ctl;

    gx_router_rtl #(
        .Cfg(Cfg),
        .MyX(MyX),
        .MyY(MyY)
    ) u_rtl (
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
  end

endmodule

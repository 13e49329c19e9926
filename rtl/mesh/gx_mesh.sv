// MeshX by MeshY router mesh with edge terminations
module gx_mesh
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                                                    clk,
  input  logic                                                    rst_n,
  // injection into each router's local input, [node]
  input  gx_flit_ctl_t [          NumNodes-1:0]                   inj_ctl,
  input  logic         [          NumNodes-1:0][PayloadWidth-1:0] inj_payload,
  output gx_link_rev_t [          NumNodes-1:0]                   inj_rev,
  // ejection from each router's local output, [node]
  output gx_flit_ctl_t [          NumNodes-1:0]                   ej_ctl,
  output logic         [          NumNodes-1:0][PayloadWidth-1:0] ej_payload,
  input  logic         [          NumNodes-1:0][      NumVcs-1:0] ej_credit,
  // settings
  input  logic         [          NumNodes-1:0][    NumPorts-1:0] anchor_en,
  input  logic         [AnchorTimeoutWidth-1:0]                   anchor_timeout
);

  localparam int unsigned NumDirections = 4;

  if (Cfg.VcDepth < 4 + 2 * Cfg.LinkStages) begin : g_depth_check
    $error(
        "VcDepth %0d is below 4 + 2 * LinkStages (%0d) and cannot cover the credit loop",
        Cfg.VcDepth,
        4 + 2 * Cfg.LinkStages
    );
  end

  // Router ports, [node][port]
  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                   router_in_ctl;
  logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0] router_in_payload;
  gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                   router_in_rev;
  gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                   router_out_rev;

  // Router outputs after the link stages, also read by monitors
  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                   link_ctl;
  logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0] link_payload;

`ifndef SYNTHESIS
  // Crossbar outputs, reverse words after the link stages and anchored VCs, for monitors
  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0] link_sent_ctl;
  gx_link_rev_t [NumNodes-1:0][NumPorts-1:0] link_rev;
  logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] link_anchored;
`endif

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    localparam int unsigned X = node % Cfg.MeshX;
    localparam int unsigned Y = node / Cfg.MeshX;

    gx_router #(
      .Cfg(Cfg),
      .MyX(X),
      .MyY(Y)
    ) u_router (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_ctl        (router_in_ctl[node]),
      .in_payload    (router_in_payload[node]),
      .in_rev        (router_in_rev[node]),
      .out_ctl       (link_ctl[node]),
      .out_payload   (link_payload[node]),
      .out_rev       (router_out_rev[node]),
      .anchor_en     (anchor_en[node]),
      .anchor_timeout(anchor_timeout)
    );

    // Local port
    assign router_in_ctl[node][PortLocal]             = inj_ctl[node];
    assign router_in_payload[node][PortLocal]         = inj_payload[node];
    assign inj_rev[node]                              = router_in_rev[node][PortLocal];
    assign ej_ctl[node]                               = link_ctl[node][PortLocal];
    assign ej_payload[node]                           = link_payload[node][PortLocal];
    assign router_out_rev[node][PortLocal].credit     = ej_credit[node];
    assign router_out_rev[node][PortLocal].anchor_req = '0;

    // Neighbour links, each input joined to the facing output of its neighbour
    for (genvar port = 0; port < NumDirections; port++) begin : g_link
      localparam bit HasNeighbour = (port == int'(PortNorth)) ? (Y + 1 < Cfg.MeshY) :
                                    (port == int'(PortEast))  ? (X + 1 < Cfg.MeshX) :
                                    (port == int'(PortSouth)) ? (Y > 0) : (X > 0);
      localparam int unsigned Neighbour = (port == int'(PortNorth)) ? node + Cfg.MeshX :
                                          (port == int'(PortEast))  ? node + 1 :
                                          (port == int'(PortSouth)) ? node - Cfg.MeshX :
                                          node - 1;
      localparam int unsigned Facing = (port + 2) % NumDirections;

      if (HasNeighbour) begin : g_joined
        assign router_in_ctl[node][port]     = link_ctl[Neighbour][Facing];
        assign router_in_payload[node][port] = link_payload[Neighbour][Facing];
        assign router_out_rev[node][port]    = router_in_rev[Neighbour][Facing];

      end else begin : g_edge
        // Nothing comes in from outside the mesh, and nothing answers a flit sent out.
        assign router_in_ctl[node][port]     = '0;
        assign router_in_payload[node][port] = '0;
        assign router_out_rev[node][port]    = '0;

`ifndef SYNTHESIS
        a_no_flit_off_edge :
        assert property (@(posedge clk) disable iff (!rst_n)
            !link_sent_ctl[node][port].valid && !link_ctl[node][port].valid);
`endif
      end
    end

`ifndef SYNTHESIS
    assign link_sent_ctl[node] = u_router.xbar_ctl;
    assign link_anchored[node] = u_router.u_allocator.anchored;

    for (genvar port = 0; port < NumPorts; port++) begin : g_monitor
      assign link_rev[node][port] = u_router.g_out[port].u_output_unit.link_rev;

      // At most one anchor holder per output link, and only on a bulk VC
      a_one_bulk_anchor :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          link_anchored[node][port]
      ) && !link_anchored[node][port][VcReqCrit] && !link_anchored[node][port][VcRespCrit]);

      // Credits rebuilt from the link, one cycle behind the allocator
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        int unsigned credits;
        logic        sent;
        logic        returned;

        assign sent = link_sent_ctl[node][port].valid
                      && (link_sent_ctl[node][port].vc == gx_vc_t'(vc));
        assign returned = link_rev[node][port].credit[vc];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) credits <= Cfg.VcDepth;
          else credits <= credits - 32'(sent) + 32'(returned);
        end

        a_sent_with_credit :
        assert property (@(posedge clk) disable iff (!rst_n) sent |-> credits > 0);
        a_head_on_empty_buffer :
        assert property (@(posedge clk) disable iff (!rst_n)
            sent && link_sent_ctl[node][port].head |-> credits == Cfg.VcDepth);
        a_credit_bound :
        assert property (@(posedge clk) disable iff (!rst_n)
            returned && !sent |-> credits < Cfg.VcDepth);
      end
    end
`endif
  end

endmodule

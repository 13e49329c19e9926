// Flits and reverse wires on every link and through every crossbar, none lost or duplicated
module gx_fv_link
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input logic                                                      clk,
  input logic                                                      rst_n,
  input gx_flit_ctl_t [NumNodes-1:0]                               inj_ctl,
  input gx_link_rev_t [NumNodes-1:0]                               inj_rev,
  input gx_flit_ctl_t [NumNodes-1:0]                               ej_ctl,
  input logic         [NumNodes-1:0][  NumVcs-1:0]                 ej_credit,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                 xbar_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0] xbar_payload,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                 link_rev,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                 router_in_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0] router_in_payload,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                 router_in_rev,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                 sw_ctl,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0]                 sw_port,
  input logic         [NumNodes-1:0][NumPorts-1:0]                 sw_grant_valid,
  input gx_vc_t       [NumNodes-1:0][NumPorts-1:0]                 sw_grant_vc
);

  localparam int unsigned Stages = Cfg.LinkStages;

  // Flits counted per VC
  function automatic logic [2:0] count_vc(gx_flit_ctl_t [NumPorts-1:0] ctl, gx_vc_t vc);
    logic [2:0] count;
    count = '0;
    for (int port = 0; port < NumPorts; port++) begin
      count += 3'(ctl[port].valid && ctl[port].vc == vc);
    end
    return count;
  endfunction

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    logic   [NumPorts-1:0] granted_q;
    gx_vc_t [NumPorts-1:0] granted_vc_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        granted_q    <= '0;
        granted_vc_q <= '0;
      end else begin
        granted_q    <= sw_grant_valid[node];
        granted_vc_q <= sw_grant_vc[node];
      end
    end

    // Switch grant to switch traversal register to crossbar output
    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
      always_comb begin
        if (rst_n) begin
          a_register_follows_grant : assert (sw_ctl[node][in_port].valid == granted_q[in_port]);
          a_register_vc : assert (!granted_q[in_port]
                                  || sw_ctl[node][in_port].vc == granted_vc_q[in_port]);
        end
      end
    end

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      always_comb begin
        if (rst_n) begin
          a_crossbar_count : assert (count_vc(sw_ctl[node], gx_vc_t'(vc))
                                     == count_vc(xbar_ctl[node], gx_vc_t'(vc)));
        end
      end
    end

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      localparam int Neighbour = gx_fv_neighbour(Cfg, node, port);
      localparam int Facing = gx_fv_facing(port);

      logic                    selected;
      gx_flit_ctl_t            from_ctl;

      always_comb begin
        selected = 1'b0;
        from_ctl = '0;
        for (int in_port = 0; in_port < NumPorts; in_port++) begin
          if (sw_ctl[node][in_port].valid && sw_port[node][in_port] == gx_port_e'(port)) begin
            selected = 1'b1;
            from_ctl = sw_ctl[node][in_port];
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          a_crossbar_flit : assert (xbar_ctl[node][port] == (selected ? from_ctl : '0));
        end
      end

      if (port == int'(PortLocal)) begin : g_local
        always_comb begin
          if (rst_n) begin
            a_inject_written : assert (router_in_ctl[node][port] == inj_ctl[node]);
            a_inject_credit : assert (router_in_rev[node][port] == inj_rev[node]);
            a_eject_sent : assert (ej_ctl[node] == xbar_ctl[node][port]);
            a_eject_credit : assert (link_rev[node][port].credit == ej_credit[node]);
            a_eject_no_request : assert (link_rev[node][port].anchor_req == '0);
          end
        end

      end else if (Neighbour < 0) begin : g_edge
        always_comb begin
          if (rst_n) begin
            a_nothing_off_edge : assert (!xbar_ctl[node][port].valid);
            a_nothing_from_edge : assert (link_rev[node][port] == '0);
          end
        end

      end else begin : g_link
        // Crossbar output and downstream reverse word, delayed by the link stages
        gx_flit_ctl_t [Stages:0]                   sent_ctl;
        logic         [Stages:0][PayloadWidth-1:0] sent_payload;
        gx_link_rev_t [Stages:0]                   back_rev;

        assign sent_ctl[0]     = xbar_ctl[node][port];
        assign sent_payload[0] = xbar_payload[node][port];
        assign back_rev[0]     = router_in_rev[Neighbour][Facing];

        for (genvar stage = 1; stage <= Stages; stage++) begin : g_stage
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              sent_ctl[stage] <= '0;
              back_rev[stage] <= '0;
            end else begin
              sent_ctl[stage] <= sent_ctl[stage-1];
              back_rev[stage] <= back_rev[stage-1];
            end
          end

          always_ff @(posedge clk) sent_payload[stage] <= sent_payload[stage-1];
        end

        // Per VC, what is written downstream is what was sent Stages cycles before
        for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
          logic sent;
          logic written;

          assign sent = sent_ctl[Stages].valid && sent_ctl[Stages].vc == gx_vc_t'(vc);
          assign written = router_in_ctl[Neighbour][Facing].valid
                           && router_in_ctl[Neighbour][Facing].vc == gx_vc_t'(vc);

          always_comb begin
            if (rst_n) begin
              a_written_as_sent : assert (written == sent);
              a_credit_returned : assert (link_rev[node][port].credit[vc]
                                          == back_rev[Stages].credit[vc]);
            end
          end
        end

        always_comb begin
          if (rst_n) begin
            a_flags_kept : assert (!sent_ctl[Stages].valid
                                   || router_in_ctl[Neighbour][Facing] == sent_ctl[Stages]);
            a_payload_kept : assert (!sent_ctl[Stages].valid
                                     || router_in_payload[Neighbour][Facing]
                                        == sent_payload[Stages]);
            a_request_returned : assert (link_rev[node][port].anchor_req
                                         == back_rev[Stages].anchor_req);
          end
        end
      end
    end
  end

endmodule

// Packet lengths along the route and the time an anchor is held
//
// The flit counts of a packet agree across every link and router, so no open packet has more
// than MaxFlits flits. An anchor then lasts at most Timeout * MaxFlits * (MaxFlits - 1) + 1
// cycles. Between two grants of the anchored VC its input can stay with the kept packet of the
// other bulk VC, which costs at most MaxFlits - 1 lost cycles, and stall runs of under Timeout
// cycles fall between them. Cycles in which a critical flit takes the output or the owning
// input are not counted, because critical traffic may preempt without limit. We prove the
// bound through a ranking lemma over the grants and the gaps between them, which keeps the
// induction shallow.
module gx_fv_release
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MaxFlits = 17,
  // Anchor timeout setting, fixed for the proof
  parameter int unsigned Timeout = 2,
  // Check the hold time, which needs a fixed timeout, or only the packet lengths
  parameter bit Hold = 1'b1,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1),
  localparam int unsigned FlitCountWidth = 5
) (
  input logic                                                                     clk,
  input logic                                                                     rst_n,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][FlitCountWidth-1:0] in_count,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][FlitCountWidth-1:0] out_count,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     in_open_q,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     out_open_q,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     packet_in,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth-1:0]     occupancy,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                                 sw_ctl,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0]                                 sw_port,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     pop,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     vc_route,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     vc_valid,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     vc_head,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     vc_active,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     credit_avail,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     vc_owner,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                     anchored,
  input logic         [NumNodes-1:0][NumPorts-1:0]                                 anchor_set,
  input logic         [NumNodes-1:0][NumPorts-1:0][AnchorTimeoutWidth-1:0]         stall_count
);

  localparam int unsigned Limit = (Timeout == 0) ? 1 : Timeout;
  localparam int unsigned GrantCost = Limit * MaxFlits;
  localparam int unsigned HoldBound = GrantCost * (MaxFlits - 1) + 1;
  localparam int unsigned HoldWidth = 12;

  typedef logic [FlitCountWidth-1:0] flits_t;

  // Turns that XY routing takes: none back the way it came, none from y into x
  function automatic logic xy_turn(int in_port, gx_port_e out_port);
    case (in_port)
      PortWest, PortEast: return out_port != gx_port_e'(in_port);
      PortNorth: return out_port == PortSouth || out_port == PortLocal;
      PortSouth: return out_port == PortNorth || out_port == PortLocal;
      default: return 1'b1;
    endcase
  endfunction

  if (Cfg.LinkStages != 0) begin : g_check_stages
    $error("the packet length lemmas assume links without stages");
  end

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    // Flits of the input VC that are in the switch traversal register
    logic [NumPorts-1:0][NumVcs-1:0] in_register;

    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        assign in_register[in_port][vc] = sw_ctl[node][in_port].valid
                                          && sw_ctl[node][in_port].vc == gx_vc_t'(vc);

        // Packet length at the input, and a head leaving alone
        always_comb begin
          if (rst_n) begin
            if (vc_valid[node][in_port][vc] || vc_active[node][in_port][vc]) begin
              a_route_xy : assert (xy_turn(in_port, vc_route[node][in_port][vc]));
            end
            if (in_register[in_port][vc]) begin
              a_register_xy : assert (xy_turn(in_port, sw_port[node][in_port]));
            end
            a_in_length : assert (in_count[node][in_port][vc] <= flits_t'(MaxFlits));
            a_in_open_length : assert (!in_open_q[node][in_port][vc]
                                       || in_count[node][in_port][vc] < flits_t'(MaxFlits));
            a_in_open_started : assert (!in_open_q[node][in_port][vc]
                                        || in_count[node][in_port][vc] != '0);
            a_in_holds_count : assert (flits_t'(occupancy[node][in_port][vc])
                                       <= in_count[node][in_port][vc]);
            if (vc_head[node][in_port][vc]) begin
              a_head_holds_all : assert (in_count[node][in_port][vc]
                                         == flits_t'(occupancy[node][in_port][vc]));
            end
            if (in_register[in_port][vc] && sw_ctl[node][in_port].head) begin
              a_head_first : assert (in_count[node][in_port][vc]
                                     == flits_t'(occupancy[node][in_port][vc]) + 1'b1);
            end
          end
        end
      end
    end

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      localparam int Neighbour = gx_fv_neighbour(Cfg, node, port);
      localparam int Facing = gx_fv_facing(port);

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        gx_port_e in_port;
        flits_t   passed;

        assign in_port = packet_in[node][port][vc];
        assign passed = out_count[node][port][vc]
                        + flits_t'(occupancy[node][in_port][vc])
                        + flits_t'(in_register[in_port][vc]);

        // Every flit of an open packet that entered the router has left, waits in its input
        // VC, or sits in the switch traversal register
        always_comb begin
          if (rst_n) begin
            a_out_length : assert (out_count[node][port][vc] <= flits_t'(MaxFlits));
            if (out_open_q[node][port][vc]) begin
              a_out_open_length : assert (out_count[node][port][vc] < flits_t'(MaxFlits));
              a_out_open_started : assert (out_count[node][port][vc] != '0);
              a_router_count : assert (in_count[node][in_port][vc] == passed);
            end
          end
        end

        if (Neighbour >= 0) begin : g_link
          always_comb begin
            if (rst_n) begin
              a_link_count : assert (in_count[Neighbour][Facing][vc] == out_count[node][port][vc]);
            end
          end
        end
      end

      // Anchor hold time, with the grants and gaps that bound it
      logic                    held;
      gx_vc_t                  held_vc;
      gx_port_e                owner;
      logic                    granted;
      logic                    stalled;
      logic                    preempted;
      logic [ HoldWidth-1:0] hold_q;
      logic [ HoldWidth-1:0] grants_q;
      logic [ HoldWidth-1:0] gap_q;
      logic                    lost_q;
      logic [ HoldWidth-1:0] lost_gap_q;
      logic                    done_q;
      logic                    fresh_q;
      logic                    held_q;
      gx_vc_t                  held_vc_q;
      logic                    restart;
      logic [ HoldWidth-1:0] hold_now;
      logic [ HoldWidth-1:0] grants_now;
      logic [ HoldWidth-1:0] gap_now;
      logic                    lost_now;
      logic [ HoldWidth-1:0] lost_gap_now;
      logic                    done_now;
      logic                    fresh_now;
      flits_t                  popped;
      gx_vc_t                  other_vc;
      logic                    lost;
      logic                    other_active;
      logic                    other_anchored;
      flits_t                  other_popped;

      always_comb begin
        held    = |anchored[node][port];
        held_vc = anchored[node][port][VcRespBulk] ? VcRespBulk : VcReqBulk;
      end

      assign owner   = vc_owner[node][port][held_vc];
      assign granted = pop[node][owner][held_vc];
      assign stalled = !vc_valid[node][owner][held_vc] || !credit_avail[node][port][held_vc];
      assign popped  = in_count[node][owner][held_vc] - flits_t'(occupancy[node][owner][held_vc]);

      // The other bulk VC of the owning input, which may keep the input
      assign other_vc     = held_vc ^ gx_vc_t'(2);
      assign lost         = !preempted && !granted && !stalled;
      assign other_active = vc_active[node][owner][other_vc];
      assign other_popped = in_count[node][owner][other_vc]
                            - flits_t'(occupancy[node][owner][other_vc]);

      always_comb begin
        other_anchored = 1'b0;
        for (int out_port = 0; out_port < NumPorts; out_port++) begin
          if (anchored[node][out_port][other_vc] && vc_owner[node][out_port][other_vc] == owner
              && vc_route[node][owner][other_vc] == gx_port_e'(out_port)) begin
            other_anchored = 1'b1;
          end
        end
      end

      always_comb begin
        preempted = 1'b0;
        for (int in_port = 0; in_port < NumPorts; in_port++) begin
          for (int vc = 0; vc < NumVcs; vc += 2) begin
            if (pop[node][in_port][vc]
                && (vc_route[node][in_port][vc] == gx_port_e'(port) || in_port == int'(owner))) begin
              preempted = 1'b1;
            end
          end
        end
      end

      // A candidate in force, before the scheduler registers it, starts a new hold. The
      // scheduler counts no stall in that cycle, so it may add one cycle to the bound. A
      // registered anchor on another VC than the one in force in the cycle before also starts
      // one, because the scheduler may register a head granted on the last hop instead.
      assign restart = anchor_set[node][port] && (!held_q || held_vc_q != held_vc);
      assign hold_now   = restart ? '0 : hold_q;
      assign grants_now = restart ? '0 : grants_q;
      assign gap_now    = restart ? '0 : gap_q;
      assign lost_now   = !restart && lost_q;
      assign lost_gap_now = restart ? '0 : lost_gap_q;
      assign done_now   = !restart && (done_q || (lost_gap_q != '0 && !other_active));
      assign fresh_now  = !restart && fresh_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q    <= 1'b0;
          held_vc_q <= VcReqBulk;
        end else begin
          held_q    <= held;
          held_vc_q <= held_vc;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_q     <= '0;
          grants_q   <= '0;
          gap_q      <= '0;
          lost_q     <= 1'b0;
          lost_gap_q <= '0;
          done_q     <= 1'b0;
          fresh_q    <= 1'b0;
        end else if (!held) begin
          hold_q     <= '0;
          grants_q   <= '0;
          gap_q      <= '0;
          lost_q     <= 1'b0;
          lost_gap_q <= '0;
          done_q     <= 1'b0;
          fresh_q    <= 1'b0;
        end else if (!anchor_set[node][port]) begin
          hold_q     <= HoldWidth'(!preempted);
          grants_q   <= HoldWidth'(!preempted && granted);
          gap_q      <= '0;
          lost_q     <= lost;
          lost_gap_q <= HoldWidth'(lost);
          done_q     <= 1'b0;
          fresh_q    <= !preempted;
        end else if (!preempted) begin
          hold_q  <= hold_now + 1'b1;
          fresh_q <= fresh_now;
          if (granted) begin
            grants_q   <= grants_now + 1'b1;
            gap_q      <= '0;
            lost_q     <= 1'b0;
            lost_gap_q <= '0;
            done_q     <= 1'b0;
          end else begin
            grants_q   <= grants_now;
            gap_q      <= gap_now + 1'b1;
            lost_q     <= !stalled;
            lost_gap_q <= lost_gap_now + HoldWidth'(!stalled);
            done_q     <= done_now;
          end
        end else begin
          hold_q     <= hold_now;
          grants_q   <= grants_now;
          gap_q      <= gap_now;
          lost_q     <= lost_now;
          lost_gap_q <= lost_gap_now;
          done_q     <= done_now;
          fresh_q    <= fresh_now;
        end
      end

      always_comb begin
        if (rst_n && Hold) begin
          a_stall_limit : assert (stall_count[node][port] < AnchorTimeoutWidth'(Limit));
          if (!held) a_stall_idle : assert (stall_count[node][port] == '0);

          if (held && anchor_set[node][port]) begin
            a_held_bound : assert (hold_now < HoldWidth'(HoldBound));

            // Ranking: every grant buys at most Limit * MaxFlits cycles
            a_hold_rank : assert (20'(hold_now)
                                  <= 20'(GrantCost) * 20'(grants_now) + 20'(gap_now)
                                     + 20'(fresh_now));

            // The head went before the anchor, and the tail has not been granted yet
            a_hold_grants : assert (grants_now < HoldWidth'(popped));
            a_hold_tail_waits : assert (in_open_q[node][owner][held_vc]
                                        || occupancy[node][owner][held_vc] != '0);

            // A gap holds stall runs of under Limit cycles, each ended by a lost cycle
            a_gap_rank : assert (20'(gap_now)
                                 <= 20'(Limit) * 20'(lost_gap_now)
                                    + 20'(stall_count[node][port]));
            a_lost_gap : assert (lost_gap_now < HoldWidth'(MaxFlits));
            if (lost_gap_now == '0) begin
              a_stall_gap : assert (gap_now == HoldWidth'(stall_count[node][port]));
            end
            if (lost_now) begin
              a_lost_stall_clear : assert (stall_count[node][port] == '0);
            end

            // A lost cycle goes to the kept packet of the other bulk VC, and only one such
            // packet fits in a gap, because its tail hands the input back
            if (lost) begin
              a_lost_to_other : assert (pop[node][owner][other_vc] && other_active);
              a_lost_one_packet : assert (!done_now);
            end
            if (lost_gap_now != '0 && !done_now) begin
              a_lost_gap_popped : assert (HoldWidth'(lost_gap_now) < HoldWidth'(other_popped));
            end
            if (done_now && other_active) begin
              a_done_unanchored : assert (!other_anchored);
            end
          end
        end
      end
    end
  end

endmodule

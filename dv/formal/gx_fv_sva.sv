// The mesh proof properties as concurrent assertions, for the simulator
//
// Bound into gx_mesh through gx_fv_probe with Sva set. The checks match gx_fv_credit, gx_fv_own,
// gx_fv_anchor, gx_fv_link, gx_fv_progress, gx_fv_opposite and gx_fv_corollary one for one, over the same
// gx_fv_model, so that a failure in either place points at the same rule. The forwarding bound of
// bulk flits, the opposite-order bound and the corollary bound hold only under the traffic rules
// of the proofs, so they are off unless a bound is given.
module gx_fv_sva
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned CritBound = 4,
  parameter int unsigned BulkBound = 0,
  parameter int unsigned OppositeBound = 0,
  parameter int unsigned CorollaryBound = 0,
  parameter int unsigned MaxFlits = 17,
  // Check the anchor hold bound of gx_fv_release
  parameter bit HoldCheck = 1'b1,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1)
) (
  input logic                                                              clk,
  input logic                                                              rst_n,
  input gx_flit_ctl_t [NumNodes-1:0]                                       inj_ctl,
  input gx_link_rev_t [NumNodes-1:0]                                       inj_rev,
  input gx_flit_ctl_t [NumNodes-1:0]                                       ej_ctl,
  input logic         [NumNodes-1:0][  NumVcs-1:0]                         ej_credit,
  input logic         [NumNodes-1:0][NumPorts-1:0]                         anchor_en,
  input logic         [AnchorTimeoutWidth-1:0]                             anchor_timeout,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                         router_in_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0]       router_in_payload,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                         router_in_rev,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                         xbar_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0]       xbar_payload,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                         link_rev,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                         sw_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0]                         sw_grant_valid,
  input gx_vc_t       [NumNodes-1:0][NumPorts-1:0]                         sw_grant_vc,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           vc_valid,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           vc_active,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           vc_route,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           vc_tail_held,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           credit_avail,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           vc_owned,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           vc_owner,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           anchored,
  input logic         [NumNodes-1:0][NumPorts-1:0]                         anchor_set,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumBulkVcs-1:0]         up_anchor,
  input logic         [NumNodes-1:0][NumPorts-1:0]                         link_ready,
  input logic         [NumNodes-1:0][NumPorts-1:0]                         link_grant,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0][CountWidth-1:0] credits,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0][CountWidth-1:0] occupancy,
  // link model
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           sent,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0][CountWidth:0] rebuilt,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           out_open_q,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           out_open,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           packet_in,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0]                         source,
  input logic         [NumNodes-1:0][NumPorts-1:0]                         source_found,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           write,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           pop,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0][CountWidth:0] held,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0][CountWidth:0] outstanding,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0]           in_open_q,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0][4:0]      in_count,
  input logic         [NumNodes-1:0][NumPorts-1:0][  NumVcs-1:0][4:0]      out_count
);

  localparam int unsigned Depth = Cfg.VcDepth;
  localparam int unsigned Stages = Cfg.LinkStages;

  typedef logic [CountWidth:0] wide_t;

  function automatic logic [2:0] count_vc(gx_flit_ctl_t [NumPorts-1:0] ctl, gx_vc_t vc);
    logic [2:0] count;
    count = '0;
    for (int port = 0; port < NumPorts; port++) begin
      count += 3'(ctl[port].valid && ctl[port].vc == vc);
    end
    return count;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    // Switch traversal registers and crossbar
    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_register
      a_register_follows_grant :
      assert property (sw_grant_valid[node][in_port]
                       |=> sw_ctl[node][in_port].valid
                           && sw_ctl[node][in_port].vc == $past(sw_grant_vc[node][in_port]));
      a_register_idle :
      assert property (!sw_grant_valid[node][in_port] |=> !sw_ctl[node][in_port].valid);
    end

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_crossbar_vc
      a_crossbar_count :
      assert property (count_vc(sw_ctl[node], gx_vc_t'(vc))
                       == count_vc(xbar_ctl[node], gx_vc_t'(vc)));
    end

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      localparam int Neighbour = gx_fv_neighbour(Cfg, node, port);
      localparam int Facing = gx_fv_facing(port);

      a_crossbar_flit :
      assert property (xbar_ctl[node][port].valid
                       |-> source_found[node][port]
                           && xbar_ctl[node][port] == sw_ctl[node][source[node][port]]);
      a_crossbar_idle :
      assert property (!source_found[node][port] |-> !xbar_ctl[node][port].valid);

      // Anchors
      a_one_anchor : assert property ($onehot0(anchored[node][port]));
      a_anchor_bulk_only :
      assert property (!anchored[node][port][VcReqCrit] && !anchored[node][port][VcRespCrit]);
      a_anchor_disabled :
      assert property (!anchor_en[node][port] |=> anchor_en[node][port] || anchored[node][port] == '0);

      for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
        localparam gx_vc_t Vc = gx_vc_t'(2 * b + 1);

        a_anchor_on_packet :
        assert property (anchored[node][port][Vc]
                         |-> vc_owned[node][port][Vc] && out_open[node][port][Vc]);
        a_up_anchor_anchored :
        assert property (up_anchor[node][port][b] |-> anchored[node][port][Vc]);
      end

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        logic [NumPorts-1:0] holders;
        logic                flit;
        logic                head;

        assign flit = sent[node][port][vc];
        assign head = xbar_ctl[node][port].head;

        for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_holder
          assign holders[in_port] = vc_active[node][in_port][vc]
                                    && vc_route[node][in_port][vc] == gx_port_e'(port);
        end

        // Credit counters
        a_rebuilt_range : assert property (rebuilt[node][port][vc] <= wide_t'(Depth));
        a_counter_range : assert property (credits[node][port][vc] <= CountWidth'(Depth));
        a_sent_with_credit : assert property (flit |-> rebuilt[node][port][vc] != '0);
        a_counter_matches :
        assert property (wide_t'(credits[node][port][vc])
                         == rebuilt[node][port][vc] - wide_t'(flit));
        a_avail_matches :
        assert property (credit_avail[node][port][vc] == (credits[node][port][vc] != '0));

        // Ownership and packets on the output link
        a_one_holder : assert property ($onehot0(holders));
        a_owned_by_holder : assert property (vc_owned[node][port][vc] == (|holders));
        a_owner_holds :
        assert property (vc_owned[node][port][vc] |-> holders[vc_owner[node][port][vc]]);
        a_flit_has_source : assert property (flit |-> source_found[node][port]);
        a_head_between_packets : assert property (flit && head |-> !out_open_q[node][port][vc]);
        a_body_inside_packet :
        assert property (flit && !head |-> out_open_q[node][port][vc]
                                           && source[node][port] == packet_in[node][port][vc]);
        a_head_on_full_credit :
        assert property (flit && head |-> rebuilt[node][port][vc] == wide_t'(Depth));

        if (Neighbour >= 0 && Stages == 0) begin : g_balance
          a_link_balance :
          assert property (rebuilt[node][port][vc]
                           == wide_t'(Depth) - outstanding[Neighbour][Facing][vc]);
        end
      end

      // Links
      if (port == int'(PortLocal)) begin : g_local
        a_inject_written : assert property (router_in_ctl[node][port] == inj_ctl[node]);
        a_inject_credit : assert property (router_in_rev[node][port] == inj_rev[node]);
        a_eject_sent : assert property (ej_ctl[node] == xbar_ctl[node][port]);
        a_eject_credit : assert property (link_rev[node][port].credit == ej_credit[node]);
        a_eject_no_request : assert property (link_rev[node][port].anchor_req == '0);

      end else if (Neighbour < 0) begin : g_edge
        a_nothing_off_edge : assert property (!xbar_ctl[node][port].valid);
        a_nothing_from_edge : assert property (link_rev[node][port] == '0);

      end else if (Stages == 0) begin : g_wire
        a_written_as_sent :
        assert property (router_in_ctl[Neighbour][Facing] == xbar_ctl[node][port]);
        a_payload_kept :
        assert property (xbar_ctl[node][port].valid
                         |-> router_in_payload[Neighbour][Facing] == xbar_payload[node][port]);
        a_reverse_returned :
        assert property (link_rev[node][port] == router_in_rev[Neighbour][Facing]);

      end else begin : g_staged
        a_written_as_sent :
        assert property (##Stages router_in_ctl[Neighbour][Facing]
                                  == $past(xbar_ctl[node][port], Stages));
        a_payload_kept :
        assert property (xbar_ctl[node][port].valid
                         |-> ##Stages router_in_payload[Neighbour][Facing]
                                      == $past(xbar_payload[node][port], Stages));
        a_reverse_returned :
        assert property (##Stages link_rev[node][port]
                                  == $past(router_in_rev[Neighbour][Facing], Stages));
      end
    end

    // Input VCs
    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        localparam int unsigned Bound = gx_vc_is_crit(gx_vc_t'(vc)) ? CritBound : BulkBound;

        logic  arrive;
        logic  leave;
        logic  credit_out;
        wide_t count;
        logic  credit;
        logic  waiting;

        assign arrive     = write[node][in_port][vc];
        assign leave      = pop[node][in_port][vc];
        assign credit_out = router_in_rev[node][in_port].credit[vc];
        assign count      = held[node][in_port][vc];

        // Occupancy and credit return
        a_held_range : assert property (count <= wide_t'(Depth));
        a_no_write_full : assert property (arrive |-> count < wide_t'(Depth));
        a_no_pop_empty : assert property (leave |-> count != '0);
        a_held_matches : assert property (wide_t'(occupancy[node][in_port][vc]) == count);
        a_credit_after_pop : assert property (leave |=> credit_out);
        a_no_stray_credit : assert property (!leave |=> !credit_out);

        // One packet at a time
        a_head_into_empty : assert property (arrive && router_in_ctl[node][in_port].head
                                             |-> count == '0);
        a_head_after_tail :
        assert property (arrive |-> router_in_ctl[node][in_port].head
                                    == !in_open_q[node][in_port][vc]);

        // Bounded forwarding
        always_comb begin
          credit = 1'b0;
          for (int port = 0; port < NumPorts; port++) begin
            if (vc_route[node][in_port][vc] == gx_port_e'(port)) begin
              credit = credit_avail[node][port][vc];
            end
          end
        end

        assign waiting = vc_valid[node][in_port][vc] && vc_active[node][in_port][vc] && credit;

        if (Bound != 0) begin : g_bound
          a_forwarded_in_time : assert property (waiting |-> ##[0:Bound-1] leave);
        end
      end

      // Anchor requests sent upstream
      for (genvar b = 0; b < NumBulkVcs; b++) begin : g_request
        localparam gx_vc_t Vc = gx_vc_t'(2 * b + 1);

        logic [NumPorts-1:0] anchored_here;

        for (genvar port = 0; port < NumPorts; port++) begin : g_port
          assign anchored_here[port] = anchored[node][port][Vc] && vc_owned[node][port][Vc]
                                       && vc_owner[node][port][Vc] == gx_port_e'(in_port);
        end

        a_request_from_anchor :
        assert property (router_in_rev[node][in_port].anchor_req[b] |-> |anchored_here);
        a_request_before_tail :
        assert property (vc_tail_held[node][in_port][Vc]
                         |=> !router_in_rev[node][in_port].anchor_req[b]);
      end
    end
  end

  // Packet lengths along the route and anchor hold time, as in gx_fv_release
  typedef logic [4:0] flits_t;

  for (genvar node = 0; node < NumNodes; node++) begin : g_length
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      localparam int Neighbour = gx_fv_neighbour(Cfg, node, port);
      localparam int Facing = gx_fv_facing(port);

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        gx_port_e in_port;
        flits_t   passed;

        assign in_port = packet_in[node][port][vc];
        assign passed = out_count[node][port][vc] + flits_t'(held[node][in_port][vc])
                        + flits_t'(sw_ctl[node][in_port].valid
                                   && sw_ctl[node][in_port].vc == gx_vc_t'(vc));

        a_in_length : assert property (in_count[node][port][vc] <= flits_t'(MaxFlits));
        a_in_open_length :
        assert property (in_open_q[node][port][vc] |-> in_count[node][port][vc] < flits_t'(MaxFlits));
        a_out_length : assert property (out_count[node][port][vc] <= flits_t'(MaxFlits));
        a_out_open_length :
        assert property (out_open_q[node][port][vc] |-> out_count[node][port][vc] < flits_t'(MaxFlits));
        a_router_count :
        assert property (out_open_q[node][port][vc] |-> in_count[node][in_port][vc] == passed);

        if (Neighbour >= 0 && Stages == 0) begin : g_link
          a_link_count :
          assert property (in_count[Neighbour][Facing][vc] == out_count[node][port][vc]);
        end
      end

      // Anchor hold time, without the cycles that a critical flit takes from it
      if (HoldCheck) begin : g_hold
        localparam int unsigned HoldWidth = 20;

        logic                 held_now;
        gx_vc_t               held_vc;
        gx_port_e             owner;
        logic                 preempted;
        logic [HoldWidth-1:0] hold_q;
        logic [HoldWidth-1:0] hold_bound;

        always_comb begin
          held_now = |anchored[node][port];
          held_vc = anchored[node][port][VcRespBulk] ? VcRespBulk : VcReqBulk;
          owner = vc_owner[node][port][held_vc];
          preempted = 1'b0;
          for (int in_port = 0; in_port < NumPorts; in_port++) begin
            for (int vc = 0; vc < NumVcs; vc += 2) begin
              if (pop[node][in_port][vc]
                  && (vc_route[node][in_port][vc] == gx_port_e'(port) || in_port == int'(owner))) begin
                preempted = 1'b1;
              end
            end
          end
          hold_bound = HoldWidth'((anchor_timeout == '0) ? 1 : anchor_timeout)
                       * HoldWidth'(MaxFlits) * HoldWidth'(MaxFlits - 1) + 1'b1;
        end

        // A candidate in force that is not registered yet starts a new hold, and so does a
        // registered anchor on another VC than the one in force in the cycle before
        logic                 held_q;
        gx_vc_t               held_vc_q;
        logic                 restart;
        logic [HoldWidth-1:0] hold_now;

        assign restart  = anchor_set[node][port] && (!held_q || held_vc_q != held_vc);
        assign hold_now = restart ? '0 : hold_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hold_q    <= '0;
            held_q    <= 1'b0;
            held_vc_q <= VcReqBulk;
          end else begin
            held_q    <= held_now;
            held_vc_q <= held_vc;
            if (!held_now) hold_q <= '0;
            else if (!anchor_set[node][port]) hold_q <= HoldWidth'(!preempted);
            else if (!preempted) hold_q <= hold_now + 1'b1;
            else hold_q <= hold_now;
          end
        end

        a_anchor_released : assert property (held_now |-> hold_now < hold_bound);
      end
    end
  end

  // Opposite-order anchor requests on the last hop of the far corner and the link below or
  // west of it
  if (NumNodes > 1) begin : g_opposite
    localparam int Dest = NumNodes - 1;
    localparam int InPort = (Cfg.MeshY > 1) ? PortSouth : PortWest;
    localparam int Up = gx_fv_neighbour(Cfg, Dest, InPort);
    localparam int UpPort = gx_fv_facing(InPort);

    logic [NumBulkVcs-1:0] holds_last;
    logic [NumBulkVcs-1:0] holds_up;
    logic [NumBulkVcs-1:0] via_in_port;
    logic [NumBulkVcs-1:0] complete;
    logic [NumBulkVcs-1:0] finished;
    logic [NumBulkVcs-1:0] opposite;

    for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
      localparam gx_vc_t Vc = gx_vc_t'(2 * b + 1);

      assign holds_last[b] = anchored[Dest][PortLocal][Vc];
      assign holds_up[b] = anchored[Up][UpPort][Vc];
      assign via_in_port[b] = vc_owned[Dest][PortLocal][Vc]
                              && vc_owner[Dest][PortLocal][Vc] == gx_port_e'(InPort);
      assign complete[b] = holds_last[b] && (!vc_owned[Up][UpPort][Vc] || holds_up[b]);
      assign finished[b] = ej_ctl[Dest].valid && ej_ctl[Dest].vc == Vc && ej_ctl[Dest].tail;
    end

    assign opposite[0] = via_in_port == '1 && holds_last[0] && holds_up[1]
                         && link_rev[Up][UpPort].anchor_req[0];
    assign opposite[1] = via_in_port == '1 && holds_last[1] && holds_up[0]
                         && link_rev[Up][UpPort].anchor_req[1];

    a_upstream_moves :
    assert property ((|opposite) && link_ready[Up][UpPort] |-> link_grant[Up][UpPort]);
    a_last_hop_moves :
    assert property ((|opposite) && link_ready[Dest][PortLocal] |-> link_grant[Dest][PortLocal]);

    c_vc1_holds_last_hop : cover property (opposite[0]);
    c_vc3_holds_last_hop : cover property (opposite[1]);

    if (OppositeBound != 0) begin : g_bound
      a_one_gets_through :
      assert property ((|opposite) |-> ##[0:OppositeBound] ((|complete) || (|finished)));
    end
  end

  // Progress corollary over the reverse path of every last-hop anchor
  if (NumNodes > 1) begin : g_corollary
    logic [NumNodes-1:0][NumBulkVcs-1:0] requesting;
    logic [NumNodes-1:0][NumBulkVcs-1:0] lacking;
    logic [NumNodes-1:0][NumBulkVcs-1:0] tail_out;
    logic [NumNodes-1:0][NumBulkVcs-1:0] requested_q;
    logic                                starved;
    logic                                holds_all;
    logic                                got_through;

    for (genvar dest = 0; dest < NumNodes; dest++) begin : g_dest
      for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
        localparam gx_vc_t Vc = gx_vc_t'(2 * b + 1);

        always_comb begin
          automatic int node = dest;
          automatic int port = PortLocal;
          automatic bit live = anchored[dest][PortLocal][Vc];

          requesting[dest][b] = 1'b0;
          lacking[dest][b] = 1'b0;
          for (int hop = 0; hop + 1 < NumNodes; hop++) begin
            automatic int in_port = int'(vc_owner[node][port][Vc]);
            automatic int up = (in_port >= PortLocal) ? -1 : gx_fv_neighbour(Cfg, node, in_port);
            automatic int up_port = gx_fv_facing(in_port);

            if (live && vc_owned[node][port][Vc] && up >= 0
                && link_rev[up][up_port].anchor_req[b]) begin
              if (hop == 0) requesting[dest][b] = 1'b1;
              if (!anchored[up][up_port][Vc]) begin
                lacking[dest][b] = 1'b1;
                live = 1'b0;
              end else begin
                node = up;
                port = up_port;
              end
            end else begin
              live = 1'b0;
            end
          end
        end

        assign tail_out[dest][b] = ej_ctl[dest].valid && ej_ctl[dest].tail && ej_ctl[dest].vc == Vc;
      end
    end

    // Requesting packets since the last one got through
    assign starved = requesting != '0 && (requesting & ~lacking) == '0;
    assign holds_all = (requesting & ~lacking) != '0;
    assign got_through = holds_all || (tail_out & (requested_q | requesting)) != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) requested_q <= '0;
      else if (got_through) requested_q <= '0;
      else requested_q <= requested_q | requesting;
    end

    c_starved : cover property (starved);

    if (CorollaryBound != 0) begin : g_bound
      a_one_holds_all : assert property (starved |-> ##[0:CorollaryBound] got_through);
    end
  end

endmodule

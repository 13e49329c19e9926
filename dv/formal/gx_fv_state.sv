// Invariants of the router state that make the mesh proofs inductive
//
// Each one holds in every reachable state and is proved along with the property it supports.
// They tie the buffer contents, the VC state, the switch traversal registers and the packet
// framing seen on the links to one another, so that induction does not start from a state that
// no traffic can reach.
module gx_fv_state
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  // VCs that the injectors may use
  parameter logic [NumVcs-1:0] UsedVcs = '1,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1),
  localparam int unsigned PtrWidth = (Cfg.VcDepth > 1) ? $clog2(Cfg.VcDepth) : 1,
  localparam int unsigned StageSlots = (Cfg.LinkStages > 0) ? Cfg.LinkStages : 1
) (
  input logic                                                                rst_n,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               out_open,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               out_open_q,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               in_open_q,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth-1:0] credits,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               sent,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               packet_in,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0]                           source,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                           sw_ctl,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0]                           sw_port,
  input logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0]         sw_payload,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               vc_valid,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               vc_head,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               vc_tail,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               vc_active,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               vc_route,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               route_latched,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][Cfg.VcDepth-1:0] read_hot,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               vc_tail_held,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               vc_owned,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               vc_owner,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth-1:0] occupancy,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][Cfg.VcDepth-1:0] head_flags,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][Cfg.VcDepth-1:0] tail_flags,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][PtrWidth-1:0] read_ptr,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][PtrWidth-1:0] write_ptr,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth-1:0] tails_held,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][PayloadWidth-1:0] front_payload,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumBulkVcs-1:0]           head_sent,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] rebuilt,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] outstanding,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0][StageSlots-1:0]           stage_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0][StageSlots-1:0][PayloadWidth-1:0] stage_payload,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0][StageSlots-1:0]           stage_rev
);

  localparam int unsigned Depth = Cfg.VcDepth;

  // Head fields routed correctly from (x, y) to a node of the mesh
  function automatic logic head_routed(logic [PayloadWidth-1:0] payload, int x, int y);
    gx_head_t head;
    head = gx_head_t'(payload);
    return head.dst_x < gx_coord_t'(Cfg.MeshX) && head.dst_y < gx_coord_t'(Cfg.MeshY)
           && head.port == gx_xy_route(gx_coord_t'(x), gx_coord_t'(y), head.dst_x, head.dst_y);
  endfunction

  function automatic gx_port_e head_port(logic [PayloadWidth-1:0] payload);
    gx_head_t head;
    head = gx_head_t'(payload);
    return head.port;
  endfunction

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    localparam int X = node % Cfg.MeshX;
    localparam int Y = node / Cfg.MeshX;

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      localparam int Neighbour = gx_fv_neighbour(Cfg, node, port);
      localparam int Facing = gx_fv_facing(port);

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        if (!UsedVcs[vc]) begin : g_unused
          always_comb begin
            if (rst_n) a_unused_vc_free : assert (!vc_owned[node][port][vc]);
          end
        end

        // An output VC stays owned until its tail has been granted
        always_comb begin
          if (rst_n) begin
            a_open_owned : assert (!out_open[node][port][vc] || vc_owned[node][port][vc]);
            a_owned_head_waits : assert (!vc_owned[node][port][vc] || out_open[node][port][vc]
                                         || vc_head[node][vc_owner[node][port][vc]][vc]);
            a_open_head_gone : assert (!vc_owned[node][port][vc] || !out_open[node][port][vc]
                                       || !vc_head[node][vc_owner[node][port][vc]][vc]);
            a_owned_unsent_full : assert (!vc_owned[node][port][vc] || out_open[node][port][vc]
                                          || credits[node][port][vc] == CountWidth'(Depth));
            a_owner_used : assert (!vc_owned[node][port][vc]
                                   || gx_fv_port_used(Cfg, node, vc_owner[node][port][vc]));
            a_sender_owns : assert (!sent[node][port][vc]
                                    || source[node][port] == vc_owner[node][port][vc]);
            a_packet_owner : assert (!out_open_q[node][port][vc]
                                     || packet_in[node][port][vc] == vc_owner[node][port][vc]);
          end
        end

        // Framing agrees across a link once the flits in its stages have landed
        if (Neighbour >= 0) begin : g_link
          logic                  landed_open;
          logic [CountWidth:0] in_flight;

          always_comb begin
            landed_open = in_open_q[Neighbour][Facing][vc];
            in_flight = '0;
            for (int stage = int'(Cfg.LinkStages) - 1; stage >= 0; stage--) begin
              if (stage_ctl[node][port][stage].valid
                  && stage_ctl[node][port][stage].vc == gx_vc_t'(vc)) begin
                landed_open = !stage_ctl[node][port][stage].tail;
                in_flight += 1'b1;
              end
              if (stage_rev[node][port][stage].credit[vc]) in_flight += 1'b1;
            end
          end

          always_comb begin
            if (rst_n) begin
              a_framing_across : assert (out_open_q[node][port][vc] == landed_open);
              a_stage_balance : assert (rebuilt[node][port][vc] + outstanding[Neighbour][Facing][vc]
                                        + in_flight == (CountWidth + 1)'(Depth));
            end
          end
        end
      end

      for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
        always_comb begin
          if (rst_n) a_head_sent : assert (head_sent[node][port][b] == out_open[node][port][2*b+1]);
        end
      end
    end

    // Heads in the link stages are routed for the router they are heading to
    for (genvar port = 0; port < NumPorts; port++) begin : g_stage
      localparam int Neighbour = gx_fv_neighbour(Cfg, node, port);

      for (genvar stage = 0; stage < int'(Cfg.LinkStages); stage++) begin : g_slot
        if (Neighbour < 0) begin : g_edge
          always_comb begin
            if (rst_n) a_stage_edge_idle : assert (!stage_ctl[node][port][stage].valid);
          end
        end else begin : g_link
          always_comb begin
            if (rst_n && stage_ctl[node][port][stage].valid
                && stage_ctl[node][port][stage].head) begin
              a_stage_head_routed : assert (head_routed(stage_payload[node][port][stage],
                                                        Neighbour % int'(Cfg.MeshX),
                                                        Neighbour / int'(Cfg.MeshX)));
            end
          end
        end
      end
    end

    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
      localparam bit Used = gx_fv_port_used(Cfg, node, gx_port_e'(in_port));

      // VCs without traffic stay empty
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_unused_vc
        if (!UsedVcs[vc]) begin : g_empty
          always_comb begin
            if (rst_n) begin
              a_unused_vc_empty : assert (occupancy[node][in_port][vc] == '0
                                          && !vc_active[node][in_port][vc]
                                          && !(sw_ctl[node][in_port].valid
                                               && sw_ctl[node][in_port].vc == gx_vc_t'(vc)));
            end
          end
        end
      end

      // Nothing ever enters from outside the mesh
      if (!Used) begin : g_unused
        always_comb begin
          if (rst_n) begin
            a_unused_idle : assert (!sw_ctl[node][in_port].valid && vc_valid[node][in_port] == '0
                                    && vc_active[node][in_port] == '0);
          end
        end
      end

      // Switch traversal register: a used port, and a head rewritten for the next router
      always_comb begin
        if (rst_n && sw_ctl[node][in_port].valid) begin
          a_register_port : assert (gx_fv_port_used(Cfg, node, sw_port[node][in_port]));
          if (sw_ctl[node][in_port].head) begin
            if (sw_port[node][in_port] == PortLocal) begin
              a_register_head_local : assert (head_port(sw_payload[node][in_port]) == PortLocal);
            end else begin
              a_register_head_next : assert (head_routed(sw_payload[node][in_port],
                  gx_fv_neighbour(Cfg, node, int'(sw_port[node][in_port])) % int'(Cfg.MeshX),
                  gx_fv_neighbour(Cfg, node, int'(sw_port[node][in_port])) / int'(Cfg.MeshX)));
            end
          end
        end
      end

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        logic [CountWidth-1:0] count;
        logic [ PtrWidth-1:0] rd;
        logic [   Depth-1:0] occupied;
        logic [   Depth-1:0] last;
        logic                tail_inside;

        assign count = occupancy[node][in_port][vc];
        assign rd    = read_ptr[node][in_port][vc];

        always_comb begin
          for (int slot = 0; slot < Depth; slot++) begin
            int offset;
            offset = (slot >= int'(rd)) ? slot - int'(rd) : slot + int'(Depth) - int'(rd);
            occupied[slot] = offset < int'(count);
            last[slot] = offset == int'(count) - 1;
          end
          tail_inside = |(tail_flags[node][in_port][vc] & occupied);
        end

        always_comb begin
          if (rst_n) begin
            // Buffer contents: a head only at the front, a tail only at the back
            a_read_ptr : assert (int'(rd) < int'(Depth));
            a_write_ptr : assert (int'(write_ptr[node][in_port][vc])
                                  == (int'(rd) + int'(count)) % int'(Depth));
            a_head_at_front : assert ((head_flags[node][in_port][vc] & occupied
                                       & ~(Depth'(1) << rd)) == '0);
            a_tail_at_back : assert ((tail_flags[node][in_port][vc] & occupied & ~last) == '0);
            a_tail_count : assert (tails_held[node][in_port][vc] == CountWidth'(tail_inside));

            // Registered front flags and route against the buffer
            a_read_hot : assert (read_hot[node][in_port][vc] == Depth'(1) << rd);
            a_front_valid : assert (vc_valid[node][in_port][vc] == (count != '0));
            a_front_head : assert (vc_head[node][in_port][vc]
                                   == (count != '0 && head_flags[node][in_port][vc][rd]));
            a_front_tail : assert (vc_tail[node][in_port][vc]
                                   == (count != '0 && tail_flags[node][in_port][vc][rd]));
            a_front_route : assert (vc_route[node][in_port][vc]
                                    == (vc_head[node][in_port][vc]
                                        ? head_port(front_payload[node][in_port][vc])
                                        : route_latched[node][in_port][vc]));

            // Front head routed for this router
            a_front_routed : assert (!vc_head[node][in_port][vc]
                                     || head_routed(front_payload[node][in_port][vc], X, Y));

            // VC state against the packet it holds
            a_idle_front_head : assert (!vc_valid[node][in_port][vc] || vc_active[node][in_port][vc]
                                        || vc_head[node][in_port][vc]);
            a_active_route : assert (!vc_active[node][in_port][vc]
                                     || gx_fv_port_used(Cfg, node, vc_route[node][in_port][vc]));
            a_open_in_buffer : assert (count == '0 || in_open_q[node][in_port][vc] == !tail_inside);
            a_open_empty : assert (count != '0
                                   || in_open_q[node][in_port][vc] == vc_active[node][in_port][vc]);
          end
        end
      end
    end
  end

endmodule

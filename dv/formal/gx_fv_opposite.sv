// Two packets that request the anchors of two shared links in opposite orders
//
// The shared links are the last hop (local output of node Dest) and the link into its input
// port InPort. The case starts when one bulk VC holds the last-hop anchor and requests the
// upstream link, while the other bulk VC, also bound for the last hop through InPort, holds the
// upstream anchor. We check that neither link idles while a flit could use it. Given a Bound, we
// also check that within Bound cycles one of the two holds every anchor it asked for on both
// links, or one of them has left the mesh with its tail.
//
// The bound is proved through a ranking measure, so that induction stays shallow. With traffic
// only along the route into Dest, every flit that is injected, crosses a link or is ejected
// lowers the measure, and a flit moves at least once every Idle cycles while the case lasts.
module gx_fv_opposite
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned Dest = 1,
  parameter int unsigned InPort = 3,
  parameter int unsigned Bound = 0,
  // Longest run of cycles without a move, 0 to leave the ranking lemmas out
  parameter int unsigned Idle = 0,
  parameter int unsigned MaxFlits = 17,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned OccupancyWidth = $clog2(Cfg.VcDepth + 1),
  localparam int unsigned FlitCountWidth = 5
) (
  input logic                                                  clk,
  input logic                                                  rst_n,
  input gx_flit_ctl_t [NumNodes-1:0]                           ej_ctl,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]             link_rev,
  input logic         [NumNodes-1:0][NumPorts-1:0]             link_ready,
  input logic         [NumNodes-1:0][NumPorts-1:0]             link_grant,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_owned,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_owner,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] anchored,
  // for the ranking measure
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]             sw_ctl,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0]             sw_port,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_valid,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_active,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_route,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] write,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] out_open_q,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][OccupancyWidth-1:0] occupancy,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][FlitCountWidth-1:0] out_count
);

  localparam int Up = gx_fv_neighbour(Cfg, Dest, InPort);
  localparam int UpPort = gx_fv_facing(InPort);
  localparam int unsigned CountWidth = 10;

  if (Up < 0) begin : g_check_link
    $error("input port %0d of node %0d has no neighbour", InPort, Dest);
  end

  logic [NumBulkVcs-1:0] holds_last;
  logic [NumBulkVcs-1:0] holds_up;
  logic [NumBulkVcs-1:0] requests_up;
  logic [NumBulkVcs-1:0] via_in_port;
  logic [NumBulkVcs-1:0] complete;
  logic [NumBulkVcs-1:0] finished;
  logic [NumBulkVcs-1:0] opposite;

  for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
    localparam gx_vc_t Vc = gx_vc_t'(2 * b + 1);

    assign holds_last[b]  = anchored[Dest][PortLocal][Vc];
    assign holds_up[b]    = anchored[Up][UpPort][Vc];
    assign requests_up[b] = link_rev[Up][UpPort].anchor_req[b];
    assign via_in_port[b] = vc_owned[Dest][PortLocal][Vc]
                            && vc_owner[Dest][PortLocal][Vc] == gx_port_e'(InPort);

    // All anchors asked for on the two links are held
    assign complete[b] = holds_last[b] && (!vc_owned[Up][UpPort][Vc] || holds_up[b]);

    assign finished[b] = ej_ctl[Dest].valid && ej_ctl[Dest].vc == Vc && ej_ctl[Dest].tail;
  end

  // Packet b holds the last hop and asks for the upstream link held by the other one
  assign opposite[0] = via_in_port == '1 && holds_last[0] && requests_up[0] && holds_up[1];
  assign opposite[1] = via_in_port == '1 && holds_last[1] && requests_up[1] && holds_up[0];

  // Cycles since the case started without either packet getting through
  logic                  armed_q;
  logic                  armed_vc_q;
  logic [CountWidth-1:0] waited_q;
  logic                  resolved;

  assign resolved = (|complete) || (|finished);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q    <= 1'b0;
      armed_vc_q <= 1'b0;
      waited_q   <= '0;
    end else if (armed_q) begin
      if (resolved) begin
        armed_q  <= 1'b0;
        waited_q <= '0;
      end else if (waited_q != '1) begin
        waited_q <= waited_q + 1'b1;
      end
    end else if (|opposite) begin
      armed_q    <= !resolved;
      armed_vc_q <= opposite[1];
      waited_q   <= '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (Bound != 0) a_one_gets_through : assert (waited_q < CountWidth'(Bound));

      // Both keep moving: the anchors never hold a link idle
      if (|opposite) begin
        a_upstream_moves : assert (!link_ready[Up][UpPort] || link_grant[Up][UpPort]);
        a_last_hop_moves : assert (!link_ready[Dest][PortLocal] || link_grant[Dest][PortLocal]);
      end

      c_vc1_holds_last_hop : cover (opposite[0]);
      c_vc3_holds_last_hop : cover (opposite[1]);
      if (FvWitness) a_witness_case : assert (opposite == '0);
    end
  end

  // Weight of an input on the route into Dest, 0 off the route
  localparam int unsigned EjectWeight = (Cfg.MeshY > 1) ? 4 : 3;
  localparam int unsigned Capacity = Cfg.VcDepth + 1;

  function automatic int unsigned stage_weight(int node, int in_port);
    if (Cfg.MeshY == 1) begin
      if (node == 0 && in_port == PortLocal) return 1;
      if (node == 1 && in_port == PortWest) return 2;
    end else begin
      if (node == 0 && in_port == PortLocal) return 1;
      if (node == 1 && in_port == PortWest) return 2;
      if (node == 1 && in_port == PortLocal) return 1;
      if (node == 3 && in_port == PortSouth) return 3;
    end
    return 0;
  endfunction

  // Output that an input on the route leads to
  function automatic gx_port_e stage_next(int node, int in_port);
    if (Cfg.MeshY == 1) return (node == 0) ? PortEast : PortLocal;
    if (node == 0) return PortEast;
    if (node == 1) return PortNorth;
    return PortLocal;
  endfunction

  function automatic int unsigned path_max();
    int unsigned sum;
    sum = 0;
    for (int node = 0; node < NumNodes; node++) begin
      for (int in_port = 0; in_port < NumPorts; in_port++) begin
        sum += stage_weight(node, in_port) * Capacity;
      end
    end
    return NumBulkVcs * (sum + EjectWeight * (MaxFlits - 1));
  endfunction

  // Traffic from the route's sources to Dest only
  function automatic bit traffic_on_route();
    if (Cfg.MeshX != 2 || Cfg.MeshY > 2 || Dest != NumNodes - 1) return 0;
    for (int node = 0; node < NumNodes; node++) begin
      if (FvDestinations[node] && node != Dest) return 0;
      if (FvSources[node] && stage_weight(node, PortLocal) == 0) return 0;
    end
    return 1;
  endfunction

  // Ranking measure over the inputs on the route into Dest. A flit in an input (buffer or switch
  // traversal register) carries the weight of that input, which is one more than the weight of
  // any input feeding it, and a flit still to be ejected carries EjectWeight. The measure counts
  // free places rather than flits, so that the flits a source may still inject are covered.
  if (Idle != 0) begin : g_rank
    localparam int unsigned PhiWidth = 10;
    localparam int unsigned PhiMax = path_max();

    if (!traffic_on_route()) begin : g_check
      $error("the ranking measure covers traffic into the far corner of a 2x1 or 2x2 mesh only");
    end
    if (Bound != 0 && Bound < Idle * (PhiMax + 1)) begin : g_check_bound
      $error("Bound must be at least %0d", Idle * (PhiMax + 1));
    end

    logic [PhiWidth-1:0] phi;
    logic                moved;

    always_comb begin
      phi   = '0;
      moved = 1'b0;
      for (int b = 0; b < NumBulkVcs; b++) begin
        automatic gx_vc_t vc = gx_vc_t'(2 * b + 1);
        if (out_open_q[Dest][PortLocal][vc]) begin
          phi += PhiWidth'(EjectWeight) * PhiWidth'(MaxFlits - 1 - int'(out_count[Dest][PortLocal][vc]));
        end else begin
          phi += PhiWidth'(EjectWeight * (MaxFlits - 1));
        end
        moved |= ej_ctl[Dest].valid && ej_ctl[Dest].vc == vc;
        for (int node = 0; node < NumNodes; node++) begin
          for (int in_port = 0; in_port < NumPorts; in_port++) begin
            if (stage_weight(node, in_port) != 0) begin
              phi += PhiWidth'(stage_weight(node, in_port)) * (PhiWidth'(Capacity)
                     - PhiWidth'(occupancy[node][in_port][vc])
                     - PhiWidth'(sw_ctl[node][in_port].valid && sw_ctl[node][in_port].vc == vc));
              moved |= write[node][in_port][vc];
            end
          end
        end
      end
    end

    // Flits only on the route, each heading for the next input on it
    for (genvar node = 0; node < NumNodes; node++) begin : g_node
      for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
        localparam bit OnRoute = stage_weight(node, in_port) != 0;

        always_comb begin
          if (rst_n) begin
            if (!OnRoute) begin
              a_off_route_empty : assert (!sw_ctl[node][in_port].valid
                                          && vc_valid[node][in_port] == '0
                                          && vc_active[node][in_port] == '0);
            end else begin
              if (sw_ctl[node][in_port].valid) begin
                a_register_on_route : assert (sw_port[node][in_port] == stage_next(node, in_port));
              end
            end
          end
        end

        for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
          always_comb begin
            if (rst_n && OnRoute && (vc_valid[node][in_port][vc] || vc_active[node][in_port][vc])) begin
              a_vc_on_route : assert (vc_route[node][in_port][vc] == stage_next(node, in_port));
            end
          end
        end
      end
    end

    // Cycles of the case since the last move
    logic [CountWidth-1:0] idle_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) idle_q <= '0;
      else if (!armed_q || resolved || moved) idle_q <= '0;
      else if (idle_q != '1) idle_q <= idle_q + 1'b1;
    end

    // Each step of the case keeps the measure, and a move lowers it
    logic [PhiWidth-1:0] phi_q;
    logic                moved_q;
    logic                stepped_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phi_q     <= '0;
        moved_q   <= 1'b0;
        stepped_q <= 1'b0;
      end else begin
        phi_q     <= phi;
        moved_q   <= moved;
        stepped_q <= armed_q && !resolved;
      end
    end

    always_comb begin
      if (rst_n && stepped_q && Bound != 0) begin
        a_phi_kept : assert (phi <= phi_q);
        if (moved_q) a_phi_falls : assert (phi < phi_q);
      end
    end

    always_comb begin
      if (rst_n && armed_q) begin
        if (FvIdleProved) begin
          assume (idle_q < CountWidth'(Idle));
          assume (out_open_q[Dest][PortLocal][{armed_vc_q, 1'b1}]);
        end else begin
          a_moves : assert (idle_q < CountWidth'(Idle));

          // The packet that held the last hop when the case started is still on its way out
          a_armed_open : assert (out_open_q[Dest][PortLocal][{armed_vc_q, 1'b1}]);
        end

        if (Bound != 0) begin
          a_ranked : assert (waited_q <= CountWidth'(Idle) * CountWidth'(PhiMax - phi) + idle_q);
        end
      end
    end
  end

endmodule

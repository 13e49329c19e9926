// Two packets that request the anchors of two shared links in opposite orders
//
// The shared links are the last hop (local output of node Dest) and the link into its input
// port InPort. The case starts when one bulk VC holds the last-hop anchor and requests the
// upstream link, while the other bulk VC, also bound for the last hop through InPort, holds the
// upstream anchor. We check that neither link idles while a flit could use it. Given a Bound, we
// also check that within Bound cycles one of the two holds every anchor it asked for on both
// links, or one of them has left the mesh with its tail.
module gx_fv_opposite
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned Dest = 1,
  parameter int unsigned InPort = 3,
  parameter int unsigned Bound = 0,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg)
) (
  input logic                                                  clk,
  input logic                                                  rst_n,
  input gx_flit_ctl_t [NumNodes-1:0]                           ej_ctl,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]             link_rev,
  input logic         [NumNodes-1:0][NumPorts-1:0]             link_ready,
  input logic         [NumNodes-1:0][NumPorts-1:0]             link_grant,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_owned,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_owner,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] anchored
);

  localparam int Up = gx_fv_neighbour(Cfg, Dest, InPort);
  localparam int UpPort = gx_fv_facing(InPort);
  localparam int unsigned CountWidth = 8;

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
  logic [CountWidth-1:0] waited_q;
  logic                  resolved;

  assign resolved = (|complete) || (|finished);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q  <= 1'b0;
      waited_q <= '0;
    end else if (armed_q) begin
      if (resolved) begin
        armed_q  <= 1'b0;
        waited_q <= '0;
      end else if (waited_q != '1) begin
        waited_q <= waited_q + 1'b1;
      end
    end else if (|opposite) begin
      armed_q  <= !resolved;
      waited_q <= '0;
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

endmodule

// Progress corollary: while packets request anchors, one of them soon holds all it requests
module gx_fv_corollary
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
    parameter gx_cfg_t Cfg = GxCfgSmall,
    parameter int unsigned Bound = 0,
    localparam int unsigned NumNodes = gx_num_nodes(Cfg)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input gx_flit_ctl_t [NumNodes-1:0]                           ej_ctl,
    input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]             link_rev,
    input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_owned,
    input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] vc_owner,
    input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] anchored
);

  localparam int unsigned CountWidth = 8;

  // Upstream output of each input port, or -1 at the local port and the edge
  function automatic int up_node(int node, int in_port);
    if (in_port >= PortLocal) return -1;
    return gx_fv_neighbour(Cfg, node, in_port);
  endfunction

  // A packet is named by its last-hop anchor, because a port holds at most one. It lacks an
  // anchor while some output on its reverse path has its request but not the anchor.
  logic [NumNodes-1:0][NumBulkVcs-1:0] requesting;
  logic [NumNodes-1:0][NumBulkVcs-1:0] lacking;
  logic [NumNodes-1:0][NumBulkVcs-1:0] tail_out;

  // Reverse path of each last-hop anchor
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
          automatic int up = up_node(node, in_port);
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
    end
  end

  for (genvar node = 0; node < NumNodes; node++) begin : g_tail
    for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
      assign tail_out[node][b] = ej_ctl[node].valid && ej_ctl[node].tail
                                 && ej_ctl[node].vc == gx_vc_t'(2 * b + 1);
    end
  end

  // Cycles since every requesting packet lacked an anchor, until one holds them all. The packets
  // that requested meanwhile are kept, because a stall timeout can end a request without any
  // packet getting through.
  logic                                  starved;
  logic                                  resolved;
  logic                                  armed_q;
  logic [CountWidth-1:0]                 waited_q;
  logic [  NumNodes-1:0][NumBulkVcs-1:0] requested_q;

  assign starved  = requesting != '0 && (requesting & ~lacking) == '0;
  assign resolved = (requesting & ~lacking) != '0 || (tail_out & (requested_q | requesting)) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q     <= 1'b0;
      waited_q    <= '0;
      requested_q <= '0;
    end else if (armed_q) begin
      if (resolved) begin
        armed_q     <= 1'b0;
        waited_q    <= '0;
        requested_q <= '0;
      end else begin
        requested_q <= requested_q | requesting;
        if (waited_q != '1) waited_q <= waited_q + 1'b1;
      end
    end else if (starved) begin
      armed_q     <= !resolved;
      waited_q    <= '0;
      requested_q <= resolved ? '0 : requesting;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_one_holds_all : assert (waited_q < CountWidth'(Bound));

      // The case is reached, lasts to the bound and ends
      c_starved : cover (starved);
      c_longest_wait : cover (armed_q && waited_q == CountWidth'(Bound - 1));
      c_resolved : cover (armed_q && resolved);
    end
  end

endmodule

// Credit counters and input buffer occupancy, rebuilt from the links
module gx_fv_credit
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1)
) (
  input logic                                                                rst_n,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                       sent,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0]         rebuilt,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth-1:0]       credits,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                       credit_avail,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                       write,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]                       pop,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0]         held,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0]         outstanding,
  input logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth-1:0]       occupancy,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                           router_in_rev
);

  localparam int unsigned Depth = Cfg.VcDepth;

  // One bit of headroom, so that an underflow shows as a value above Depth
  typedef logic [CountWidth:0] wide_t;

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      localparam int Neighbour = gx_fv_neighbour(Cfg, node, port);
      localparam int Facing = gx_fv_facing(port);

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        wide_t counter;
        logic  credit_out;

        assign counter = wide_t'(credits[node][port][vc]);
        assign credit_out = router_in_rev[node][port].credit[vc];

        always_comb begin
          if (rst_n) begin
            // Output credit counter, rebuilt and in the output unit
            a_rebuilt_range : assert (rebuilt[node][port][vc] <= wide_t'(Depth));
            a_counter_range : assert (counter <= wide_t'(Depth));
            a_sent_with_credit : assert (!sent[node][port][vc] || rebuilt[node][port][vc] != '0);
            a_counter_matches : assert (counter == rebuilt[node][port][vc]
                                                   - wide_t'(sent[node][port][vc]));
            a_avail_matches : assert (credit_avail[node][port][vc] == (counter != '0));

            // Input VC occupancy
            a_held_range : assert (held[node][port][vc] <= wide_t'(Depth));
            a_no_write_full : assert (!write[node][port][vc]
                                      || held[node][port][vc] < wide_t'(Depth));
            a_no_pop_empty : assert (!pop[node][port][vc] || held[node][port][vc] != '0);
            a_held_matches : assert (wide_t'(occupancy[node][port][vc]) == held[node][port][vc]);

            // Credits not yet returned are in the buffer or on their way back
            a_outstanding : assert (outstanding[node][port][vc]
                                    == held[node][port][vc] + wide_t'(credit_out));
          end
        end

        // Across a link without stages the upstream counter mirrors the downstream buffer
        if (Neighbour >= 0 && Cfg.LinkStages == 0) begin : g_link
          always_comb begin
            if (rst_n) begin
              a_link_balance : assert (rebuilt[node][port][vc]
                                       == wide_t'(Depth) - outstanding[Neighbour][Facing][vc]);
            end
          end
        end
      end
    end
  end

endmodule

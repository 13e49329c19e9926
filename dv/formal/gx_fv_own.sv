// Output VC ownership and one packet per VC buffer
module gx_fv_own
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1)
) (
  input logic                                                          rst_n,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                     xbar_ctl,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                     router_in_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         vc_active,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         vc_route,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         vc_owned,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         vc_owner,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         sent,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] rebuilt,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         out_open_q,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         packet_in,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0]                     source,
  input logic         [NumNodes-1:0][NumPorts-1:0]                     source_found,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         write,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] held,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]         in_open_q
);

  localparam int unsigned Depth = Cfg.VcDepth;

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        logic [NumPorts-1:0] holders;
        logic                head;

        // Input VCs that hold this output VC by their own state
        for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_holder
          assign holders[in_port] = vc_active[node][in_port][vc]
                                    && vc_route[node][in_port][vc] == gx_port_e'(port);
        end

        assign head = xbar_ctl[node][port].head;

        always_comb begin
          if (rst_n) begin
            // At most one input VC holds an output VC, and it is the recorded owner
            a_one_holder : assert ((holders & (holders - 1'b1)) == '0);
            a_owned_by_holder : assert (vc_owned[node][port][vc] == (|holders));
            a_owner_holds : assert (!vc_owned[node][port][vc]
                                    || holders[vc_owner[node][port][vc]]);

            // Every flit of a packet comes from the input that sent its head
            if (sent[node][port][vc]) begin
              a_flit_has_source : assert (source_found[node][port]);
              a_head_between_packets : assert (!head || !out_open_q[node][port][vc]);
              a_body_inside_packet : assert (head || out_open_q[node][port][vc]);
              a_body_same_input : assert (head || source[node][port] == packet_in[node][port][vc]);

              // A head leaves only into an empty downstream buffer
              a_head_on_full_credit : assert (!head || rebuilt[node][port][vc]
                                                         == (CountWidth + 1)'(Depth));
            end

            // One packet at a time in every input VC buffer
            if (write[node][port][vc]) begin
              a_head_into_empty : assert (!router_in_ctl[node][port].head
                                          || held[node][port][vc] == '0);
              a_head_after_tail : assert (router_in_ctl[node][port].head
                                          == !in_open_q[node][port][vc]);
            end
          end
        end
      end
    end
  end

endmodule

// Anchor holders, anchored packets and upstream anchor requests
module gx_fv_anchor
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg)
) (
  input logic                                                      clk,
  input logic                                                      rst_n,
  input logic         [NumNodes-1:0][NumPorts-1:0]                 anchor_en,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     out_open,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                 router_in_rev,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     vc_tail_held,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     vc_owned,
  input gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     vc_owner,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     anchored,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumBulkVcs-1:0] up_anchor,
  input logic         [NumNodes-1:0][NumPorts-1:0][NumBulkVcs-1:0] up_anchor_out
);

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    logic [NumPorts-1:0]                  anchor_en_q;
    logic [NumPorts-1:0][NumVcs-1:0]      tail_held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        anchor_en_q <= '0;
        tail_held_q <= '0;
      end else begin
        anchor_en_q <= anchor_en[node];
        tail_held_q <= vc_tail_held[node];
      end
    end

    // Output ports
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      always_comb begin
        if (rst_n) begin
          a_one_holder : assert ((anchored[node][port] & (anchored[node][port] - 1'b1)) == '0);
          a_bulk_only : assert (!anchored[node][port][VcReqCrit]
                                && !anchored[node][port][VcRespCrit]);

          // A registered anchor needs the enable of the cycle before, an anchor in force
          // the enable of this cycle
          a_enabled : assert (anchored[node][port] == '0 || anchor_en_q[port]
                              || anchor_en[node][port]);
        end
      end

      for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
        localparam gx_vc_t Vc = gx_vc_t'(2 * b + 1);

        // Head granted and tail not yet granted, as the crossbar shows a cycle later
        always_comb begin
          if (rst_n) begin
            a_anchor_on_packet : assert (!anchored[node][port][Vc]
                                         || (vc_owned[node][port][Vc] && out_open[node][port][Vc]));
            a_up_anchor_anchored : assert (!up_anchor[node][port][b] || anchored[node][port][Vc]);
          end
        end
      end
    end

    // Requests sent upstream on each input port
    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
      for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
        localparam gx_vc_t Vc = gx_vc_t'(2 * b + 1);

        logic [NumPorts-1:0] anchored_here;
        logic [NumPorts-1:0] routed_here;

        for (genvar port = 0; port < NumPorts; port++) begin : g_port
          assign anchored_here[port] = anchored[node][port][Vc] && vc_owned[node][port][Vc]
                                       && vc_owner[node][port][Vc] == gx_port_e'(in_port);
          assign routed_here[port] = up_anchor[node][port][b]
                                     && vc_owner[node][port][Vc] == gx_port_e'(in_port);
        end

        // The allocator registers each request after sending it to the next owner, which
        // matches the schedulers' registered requests sent to the registered owners
        always_comb begin
          if (rst_n) a_request_routed : assert (up_anchor_out[node][in_port][b] == |routed_here);
        end

        always_comb begin
          if (rst_n && router_in_rev[node][in_port].anchor_req[b]) begin
            a_request_from_anchor : assert (|anchored_here);
            a_request_before_tail : assert (!tail_held_q[in_port][Vc]);
          end
        end
      end
    end
  end

endmodule

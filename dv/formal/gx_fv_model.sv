// Credits, occupancy and packet framing rebuilt from the links, shared by the checkers
module gx_fv_model
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1)
) (
  input  logic                                                                clk,
  input  logic                                                                rst_n,
  input  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                           xbar_ctl,
  input  gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                           link_rev,
  input  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                           router_in_ctl,
  input  gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                           router_in_rev,
  input  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                           sw_ctl,
  input  gx_port_e     [NumNodes-1:0][NumPorts-1:0]                           sw_port,
  input  logic         [NumNodes-1:0][NumPorts-1:0]                           sw_grant_valid,
  input  gx_vc_t       [NumNodes-1:0][NumPorts-1:0]                           sw_grant_vc,
  // output side, [node][output port][vc]
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               sent,
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] rebuilt,
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               out_open_q,
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               out_open,
  output gx_port_e     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               packet_in,
  output gx_port_e     [NumNodes-1:0][NumPorts-1:0]                           source,
  output logic         [NumNodes-1:0][NumPorts-1:0]                           source_found,
  // input side, [node][input port][vc]
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               write,
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               pop,
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] held,
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] outstanding,
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               in_open_q
);

  localparam int unsigned Depth = Cfg.VcDepth;

  typedef logic [CountWidth:0] wide_t;

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    // Input port whose switch traversal register drives each output
    always_comb begin
      for (int port = 0; port < NumPorts; port++) begin
        source[node][port]       = PortLocal;
        source_found[node][port] = 1'b0;
        for (int in_port = 0; in_port < NumPorts; in_port++) begin
          if (sw_ctl[node][in_port].valid && sw_port[node][in_port] == gx_port_e'(port)) begin
            source[node][port]       = gx_port_e'(in_port);
            source_found[node][port] = 1'b1;
          end
        end
      end
    end

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        // Output link: credits and the packet between head and tail
        assign sent[node][port][vc] = xbar_ctl[node][port].valid
                                      && xbar_ctl[node][port].vc == gx_vc_t'(vc);
        assign out_open[node][port][vc] = sent[node][port][vc] ? !xbar_ctl[node][port].tail
                                                               : out_open_q[node][port][vc];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rebuilt[node][port][vc]    <= wide_t'(Depth);
            out_open_q[node][port][vc] <= 1'b0;
            packet_in[node][port][vc]  <= PortLocal;
          end else begin
            rebuilt[node][port][vc] <= rebuilt[node][port][vc] - wide_t'(sent[node][port][vc])
                                       + wide_t'(link_rev[node][port].credit[vc]);
            out_open_q[node][port][vc] <= out_open[node][port][vc];
            if (sent[node][port][vc] && xbar_ctl[node][port].head) begin
              packet_in[node][port][vc] <= source[node][port];
            end
          end
        end

        // Input VC: occupancy, credits owed upstream and the packet as written
        assign write[node][port][vc] = router_in_ctl[node][port].valid
                                       && router_in_ctl[node][port].vc == gx_vc_t'(vc);
        assign pop[node][port][vc] = sw_grant_valid[node][port]
                                     && sw_grant_vc[node][port] == gx_vc_t'(vc);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            held[node][port][vc]        <= '0;
            outstanding[node][port][vc] <= '0;
            in_open_q[node][port][vc]   <= 1'b0;
          end else begin
            held[node][port][vc] <= held[node][port][vc] + wide_t'(write[node][port][vc])
                                    - wide_t'(pop[node][port][vc]);
            outstanding[node][port][vc] <= outstanding[node][port][vc]
                                           + wide_t'(write[node][port][vc])
                                           - wide_t'(router_in_rev[node][port].credit[vc]);
            if (write[node][port][vc]) in_open_q[node][port][vc] <= !router_in_ctl[node][port].tail;
          end
        end
      end
    end
  end

endmodule

// Flits of the current packet seen at every router input and output
module gx_fv_count
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned FlitCountWidth = 5
) (
  input  logic                                                                     clk,
  input  logic                                                                     rst_n,
  input  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                                xbar_ctl,
  input  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                                router_in_ctl,
  // [node][input port][vc] and [node][output port][vc]
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][FlitCountWidth-1:0] in_count,
  output logic         [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][FlitCountWidth-1:0] out_count
);

  // A head restarts the count, so a count stays with its packet after the tail
  function automatic logic [FlitCountWidth-1:0] next_count(logic [FlitCountWidth-1:0] count,
                                                           gx_flit_ctl_t ctl);
    if (ctl.head) return FlitCountWidth'(1);
    if (count == '1) return count;
    return count + 1'b1;
  endfunction

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            in_count[node][port][vc]  <= '0;
            out_count[node][port][vc] <= '0;
          end else begin
            if (router_in_ctl[node][port].valid && router_in_ctl[node][port].vc == gx_vc_t'(vc)) begin
              in_count[node][port][vc] <= next_count(in_count[node][port][vc],
                                                     router_in_ctl[node][port]);
            end
            if (xbar_ctl[node][port].valid && xbar_ctl[node][port].vc == gx_vc_t'(vc)) begin
              out_count[node][port][vc] <= next_count(out_count[node][port][vc],
                                                      xbar_ctl[node][port]);
            end
          end
        end
      end
    end
  end

endmodule

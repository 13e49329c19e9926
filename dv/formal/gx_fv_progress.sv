// Bounded forwarding: a front flit of an active input VC with a credit downstream leaves in time
module gx_fv_progress
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  // Cycles within which a waiting flit is forwarded, 0 for no check
  parameter int unsigned CritBound = 4,
  parameter int unsigned BulkBound = 0,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg)
) (
  input logic                                                  clk,
  input logic                                                  rst_n,
  input logic     [NumNodes-1:0][NumPorts-1:0]                 sw_grant_valid,
  input gx_vc_t   [NumNodes-1:0][NumPorts-1:0]                 sw_grant_vc,
  input logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     vc_valid,
  input logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     vc_active,
  input gx_port_e [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     vc_route,
  input logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]     credit_avail
);

  localparam int unsigned WaitWidth = 8;

  // Waits that reached the last cycle of their bound, [node][input port][vc]
  logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0] at_bound;
  logic                                          crit_at_bound;
  logic                                          bulk_at_bound;

  always_comb begin
    crit_at_bound = 1'b0;
    bulk_at_bound = 1'b0;
    for (int node = 0; node < NumNodes; node++) begin
      for (int in_port = 0; in_port < NumPorts; in_port++) begin
        for (int vc = 0; vc < NumVcs; vc++) begin
          if (gx_vc_is_crit(gx_vc_t'(vc))) crit_at_bound |= at_bound[node][in_port][vc];
          else bulk_at_bound |= at_bound[node][in_port][vc];
        end
      end
    end
  end

  // Each bound is reached, so it is not loose
  if (CritBound != 0) begin : g_crit_cover
    always_comb begin
      if (rst_n) c_crit_longest_wait : cover (crit_at_bound);
    end
  end

  if (BulkBound != 0) begin : g_bulk_cover
    always_comb begin
      if (rst_n) c_bulk_longest_wait : cover (bulk_at_bound);
    end
  end

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        localparam int unsigned Bound = gx_vc_is_crit(gx_vc_t'(vc)) ? CritBound : BulkBound;

        logic                 credit;
        logic                 waiting;
        logic                 popped;
        logic [WaitWidth-1:0] wait_q;

        always_comb begin
          credit = 1'b0;
          for (int port = 0; port < NumPorts; port++) begin
            if (vc_route[node][in_port][vc] == gx_port_e'(port)) begin
              credit = credit_avail[node][port][vc];
            end
          end
        end

        // Cycles the front flit has waited so far without being forwarded
        assign waiting = vc_valid[node][in_port][vc] && vc_active[node][in_port][vc] && credit;
        assign popped = sw_grant_valid[node][in_port]
                        && sw_grant_vc[node][in_port] == gx_vc_t'(vc);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) wait_q <= '0;
          else if (waiting && !popped && wait_q != '1) wait_q <= wait_q + 1'b1;
          else if (!waiting || popped) wait_q <= '0;
        end

        assign at_bound[node][in_port][vc] = (Bound != 0) && waiting
                                             && wait_q == WaitWidth'(Bound - 1);

        if (Bound != 0) begin : g_bound
          always_comb begin
            if (rst_n) a_forwarded_in_time : assert (wait_q < WaitWidth'(Bound));
          end
        end
      end
    end
  end

endmodule

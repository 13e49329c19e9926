// Bound into gx_mesh: every router output sends a head on a VC only when the downstream buffer
// of that VC is empty and no packet is open on it, so a VC buffer holds one packet at a time
module gx_tb_vc_monitor
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter type sent_t = logic,
  parameter type rev_t = logic
) (
  input logic  clk,
  input logic  rst_n,
  input sent_t link_sent_ctl,
  input rev_t  link_rev
);

  localparam int Nodes = Cfg.MeshX * Cfg.MeshY;
  localparam int Depth = Cfg.VcDepth;

  int credits[Nodes][NumPorts][NumVcs];
  bit open[Nodes][NumPorts][NumVcs];
  longint heads;

  task automatic check_link(int node, int port);
    gx_flit_ctl_t sent;
    gx_link_rev_t reverse;
    int vc;
    sent = link_sent_ctl[node][port];
    reverse = link_rev[node][port];
    if (sent.valid) begin
      vc = int'(sent.vc);
      if (sent.head) begin
        if (credits[node][port][vc] != Depth || open[node][port][vc]) begin
          $fatal(1, "router %0d port %0d vc %0d: head sent with %0d of %0d credits, packet open %0b",
                 node, port, vc, credits[node][port][vc], Depth, open[node][port][vc]);
        end
        open[node][port][vc] = !sent.tail;
        heads++;
      end else begin
        if (!open[node][port][vc]) begin
          $fatal(1, "router %0d port %0d vc %0d: body flit with no packet open", node, port, vc);
        end
        if (sent.tail) open[node][port][vc] = 0;
      end
      credits[node][port][vc]--;
      if (credits[node][port][vc] < 0) begin
        $fatal(1, "router %0d port %0d vc %0d: flit sent without a credit", node, port, vc);
      end
    end
    for (int credit_vc = 0; credit_vc < NumVcs; credit_vc++) begin
      if (!reverse.credit[credit_vc]) continue;
      credits[node][port][credit_vc]++;
      if (credits[node][port][credit_vc] > Depth) begin
        $fatal(1, "router %0d port %0d vc %0d: more than %0d credits returned", node, port,
               credit_vc, Depth);
      end
    end
  endtask

  // The mesh reset takes effect only at a clock edge, so the links carry the
  // seed's values until the first reset is seen
  bit reset_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen = 1;
      for (int node = 0; node < Nodes; node++)
        for (int port = 0; port < NumPorts; port++)
          for (int vc = 0; vc < NumVcs; vc++) begin
            credits[node][port][vc] = Depth;
            open[node][port][vc] = 0;
          end
    end else if (reset_seen) begin
      for (int node = 0; node < Nodes; node++)
        for (int port = 0; port < NumPorts; port++) check_link(node, port);
    end
  end

  initial begin
    heads = 0;
    reset_seen = 0;
  end

endmodule

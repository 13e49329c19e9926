// Idle lemma of the opposite-order case, split by the route stage that moves next
module gx_fv_stages
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
    parameter gx_cfg_t Cfg = FvCfg,
    parameter int unsigned Idle = 5,
    localparam int unsigned NumNodes = gx_num_nodes(Cfg),
    localparam int unsigned LimitWidth = 8
) (
    input logic                                                      rst_n,
    input logic                                                      armed,
    input logic                                                      moved,
    input logic         [         9:0]                               idle,
    input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                 sw_ctl,
    input logic         [NumNodes-1:0][NumPorts-1:0]                 sw_grant_valid,
    input logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0] vc_valid,
    input logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0] vc_active,
    input logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0] credit_avail,
    input logic         [NumNodes-1:0][  NumVcs-1:0]                 ej_credit,
    input logic         [NumNodes-1:0][  NumVcs-1:0]                 inj_open,
    input logic         [NumNodes-1:0][  NumVcs-1:0]                 inj_credit,
    input logic         [NumNodes-1:0][  NumVcs-1:0][LimitWidth-1:0] inj_idle
);

  localparam int unsigned Dest = NumNodes - 1;
  localparam int unsigned LastIn = (Cfg.MeshY > 1) ? PortSouth : PortWest;
  localparam int unsigned Never = 15;

  // Inputs on the route into Dest
  function automatic bit on_route(int node, int in_port);
    if (node == 0 && in_port == PortLocal) return 1;
    if (node == 1 && in_port == PortWest) return 1;
    if (Cfg.MeshY > 1 && node == 1 && in_port == PortLocal) return 1;
    if (Cfg.MeshY > 1 && node == 3 && in_port == PortSouth) return 1;
    return 0;
  endfunction

  // Cycles until some stage is sure to move a flit. Each count falls by one in a cycle without a
  // move, so the lemma below closes in one step.
  logic [3:0] due;

  always_comb begin
    automatic bit traversing = 1'b0;
    automatic bit granted = 1'b0;

    for (int node = 0; node < NumNodes; node++) begin
      for (int in_port = 0; in_port < NumPorts; in_port++) begin
        if (on_route(node, in_port)) begin
          traversing |= sw_ctl[node][in_port].valid;
          granted |= sw_grant_valid[node][in_port];
        end
      end
    end

    due = 4'(Never);
    if (moved || traversing) begin
      due = '0;
    end else if (granted) begin
      due = 4'd1;
    end else begin
      for (int b = 0; b < NumBulkVcs; b++) begin
        automatic int vc = 2 * b + 1;

        // Ejector credit, then the counter, then the grant
        if (vc_valid[Dest][LastIn][vc] && vc_active[Dest][LastIn][vc]
            && !credit_avail[Dest][PortLocal][vc]) begin
          if (ej_credit[Dest][vc] && due > 4'd2) due = 4'd2;
          else if (due > 4'd3) due = 4'd3;
        end

        // Open packet with a credit at a source
        for (int node = 0; node < NumNodes; node++) begin
          if (FvSources[node] && inj_open[node][vc] && inj_credit[node][vc]
              && inj_idle[node][vc] < LimitWidth'(FvInjectLimit)) begin
            if (due > 4'(FvInjectLimit - 1 - int'(inj_idle[node][vc]))) begin
              due = 4'(FvInjectLimit - 1 - int'(inj_idle[node][vc]));
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && armed) begin
      if (FvIdleProved)
        assume (idle + 10'(due) < 10'(Idle));
        else a_stage_due : assert (idle + 10'(due) < 10'(Idle));
    end
  end

endmodule

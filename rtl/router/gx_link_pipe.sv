// Link pipeline stages for flits and the reverse credit and anchor wires
module gx_link_pipe
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned Stages = 0,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  gx_flit_ctl_t                    fwd_in_ctl,
  input  logic         [PayloadWidth-1:0] fwd_in_payload,
  output gx_flit_ctl_t                    fwd_out_ctl,
  output logic         [PayloadWidth-1:0] fwd_out_payload,
  input  gx_link_rev_t                    rev_in,
  output gx_link_rev_t                    rev_out
);

  if (Stages > 2) begin : g_stages_check
    $error("gx_link_pipe supports 0 to 2 stages, got %0d", Stages);
  end

  if (Stages == 0) begin : g_wire
    assign fwd_out_ctl     = fwd_in_ctl;
    assign fwd_out_payload = fwd_in_payload;
    assign rev_out         = rev_in;

  end else begin : g_regs
    gx_flit_ctl_t [Stages-1:0]                   ctl_q;
    logic         [Stages-1:0][PayloadWidth-1:0] payload_q;
    gx_link_rev_t [Stages-1:0]                   rev_q;

    // Control and reverse wires
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctl_q <= '0;
        rev_q <= '0;
      end else begin
        ctl_q[0] <= fwd_in_ctl;
        rev_q[0] <= rev_in;
        for (int stage = 1; stage < Stages; stage++) begin
          ctl_q[stage] <= ctl_q[stage-1];
          rev_q[stage] <= rev_q[stage-1];
        end
      end
    end

    // Payload, loaded only with a valid flit
    always_ff @(posedge clk) begin
      if (fwd_in_ctl.valid) payload_q[0] <= fwd_in_payload;
      for (int stage = 1; stage < Stages; stage++) begin
        if (ctl_q[stage-1].valid) payload_q[stage] <= payload_q[stage-1];
      end
    end

    assign fwd_out_ctl     = ctl_q[Stages-1];
    assign fwd_out_payload = payload_q[Stages-1];
    assign rev_out         = rev_q[Stages-1];
  end

`ifndef SYNTHESIS
  // Link control is driven once out of reset
  a_fwd_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fwd_in_ctl));
  a_rev_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rev_in));
`endif

endmodule

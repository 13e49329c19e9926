// Router output port: credit counters, output VC ownership and link pipeline stages
//
// A switch grant takes a credit and a credit pulse from downstream gives one
// back, both at the end of the allocation cycle. A VC allocation grant sets
// ownership, and the switch grant of the owner's tail clears it. The link
// stages sit here, so the counters and the anchor requests see the reverse word
// after the same delay as the flits.
module gx_output_unit
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned Stages = 0,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                            clk,
  input  logic                            rst_n,
  // from the crossbar
  input  gx_flit_ctl_t                    xbar_ctl,
  input  logic         [PayloadWidth-1:0] xbar_payload,
  // link
  output gx_flit_ctl_t                    out_ctl,
  output logic         [PayloadWidth-1:0] out_payload,
  input  gx_link_rev_t                    out_rev,
  // from the allocator
  input  logic         [      NumVcs-1:0] vc_alloc,
  input  gx_port_e     [      NumVcs-1:0] vc_alloc_in,
  input  logic                            grant_valid,
  input  gx_vc_t                          grant_vc,
  input  logic                            grant_tail,
  // output VC state
  output logic         [      NumVcs-1:0] credit_avail,
  output logic         [      NumVcs-1:0] vc_free,
  output logic         [      NumVcs-1:0] vc_owned,
  output gx_port_e     [      NumVcs-1:0] vc_owner,
  output logic         [  NumBulkVcs-1:0] down_anchor_req
);

  localparam int unsigned Depth = Cfg.VcDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [CountWidth-1:0] count_t;

  gx_link_rev_t link_rev;

  // Link stages
  gx_link_pipe #(
    .Cfg   (Cfg),
    .Stages(Stages)
  ) u_link_pipe (
    .clk            (clk),
    .rst_n          (rst_n),
    .fwd_in_ctl     (xbar_ctl),
    .fwd_in_payload (xbar_payload),
    .fwd_out_ctl    (out_ctl),
    .fwd_out_payload(out_payload),
    .rev_in         (out_rev),
    .rev_out        (link_rev)
  );

  assign down_anchor_req = link_rev.anchor_req;

  // Per-VC credits and ownership
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    count_t   credits_q;
    logic     owned_q;
    gx_port_e owner_q;
    logic     credit_avail_q;
    logic     free_q;
    logic     take;
    logic     give;
    logic     release_vc;

    assign take       = grant_valid && (grant_vc == gx_vc_t'(vc));
    assign give       = link_rev.credit[vc];
    assign release_vc = take && grant_tail;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits_q <= count_t'(Depth);
      end else if (take && !give) begin
        credits_q <= credits_q - 1'b1;
      end else if (give && !take) begin
        credits_q <= credits_q + 1'b1;
      end
    end

    // A one-flit packet can be allocated and leave in the same cycle, so the
    // release wins over the allocation.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owned_q <= 1'b0;
        owner_q <= PortLocal;
      end else begin
        if (release_vc) owned_q <= 1'b0;
        else if (vc_alloc[vc]) owned_q <= 1'b1;
        if (vc_alloc[vc]) owner_q <= vc_alloc_in[vc];
      end
    end

    // Allocation flags
    // The allocator reads these at the start of its path, so they are registered. Their next
    // values are formed for both outcomes of the switch grant, which then only selects.
    logic avail_take;
    logic avail_stay;
    logic full_take;
    logic full_stay;
    logic owned_stay;

    assign avail_take = give ? (credits_q != '0) : (credits_q > count_t'(1));
    assign avail_stay = give || (credits_q != '0);
    assign full_take  = give ? (credits_q == count_t'(Depth)) : (credits_q == count_t'(Depth + 1));
    assign full_stay  = give ? (credits_q == count_t'(Depth - 1)) : (credits_q == count_t'(Depth));
    assign owned_stay = owned_q || vc_alloc[vc];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_avail_q <= 1'b1;
        free_q         <= 1'b1;
      end else if (take) begin
        credit_avail_q <= avail_take;
        free_q         <= full_take && (grant_tail || !owned_stay);
      end else begin
        credit_avail_q <= avail_stay;
        free_q         <= full_stay && !owned_stay;
      end
    end

    assign credit_avail[vc] = credit_avail_q;
    assign vc_free[vc]      = free_q;
    assign vc_owned[vc]     = owned_q;
    assign vc_owner[vc]     = owner_q;

`ifndef SYNTHESIS
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credits_q <= count_t'(Depth));
    a_no_grant_without_credit :
    assert property (@(posedge clk) disable iff (!rst_n) take |-> credit_avail[vc]);
    a_no_credit_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        give && !take |-> credits_q < count_t'(Depth));
    a_alloc_only_free :
    assert property (@(posedge clk) disable iff (!rst_n) vc_alloc[vc] |-> vc_free[vc]);
    a_grant_owned :
    assert property (@(posedge clk) disable iff (!rst_n) take |-> owned_q || vc_alloc[vc]);
    a_credit_flag :
    assert property (@(posedge clk) disable iff (!rst_n) credit_avail_q == (credits_q != '0));
    a_free_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_q == (!owned_q && credits_q == count_t'(Depth)));
    a_alloc_owner_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        vc_alloc[vc] |-> vc_alloc_in[vc] <= PortLocal);
`endif
  end

`ifndef SYNTHESIS
  logic   granted_q;
  gx_vc_t granted_vc_q;
  logic   granted_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q      <= 1'b0;
      granted_vc_q   <= '0;
      granted_tail_q <= 1'b0;
    end else begin
      granted_q      <= grant_valid;
      granted_vc_q   <= grant_vc;
      granted_tail_q <= grant_tail;
    end
  end

  // The crossbar drives exactly the flit granted in the cycle before
  a_xbar_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) xbar_ctl.valid == granted_q);
  a_xbar_flit_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_ctl.valid |-> xbar_ctl.vc == granted_vc_q && xbar_ctl.tail == granted_tail_q);
`endif

endmodule

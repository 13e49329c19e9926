// Output port link scheduler: critical first, then the anchored bulk VC, then round robin
//
// We see at most one candidate per output VC, each with a credit, and grant one of them in
// the same cycle. A critical candidate wins by a two-way round robin, the anchored bulk VC
// comes next, and everything else goes by round robin from LastVC, body flits before new
// heads. A request from the downstream router (or a sent head on the last hop) puts its VC
// in force at once and sets the anchor at the end of the cycle, the last hop already in the
// cycle its head is granted. The anchor is handed upstream as a registered request and is
// dropped on the tail, a stall timeout or disable.
module gx_link_sched
  import gx_pkg::*;
#(
  // Cfg is taken for a uniform parameter list and is not read here
  /* verilator lint_off UNUSEDPARAM */
  parameter gx_cfg_t Cfg = GxCfgSmall,
  /* verilator lint_on UNUSEDPARAM */
  parameter bit LastHop = 1'b0
) (
  input  logic                            clk,
  input  logic                            rst_n,
  // per output VC, after the input stage and VC allocation
  input  logic   [            NumVcs-1:0] ready,
  input  logic   [            NumVcs-1:0] ready_head,
  input  logic   [            NumVcs-1:0] ready_tail,
  // output VC state and the owning input VC
  input  logic   [            NumVcs-1:0] vc_owned,
  input  logic   [            NumVcs-1:0] vc_credit_avail,
  input  logic   [            NumVcs-1:0] owner_valid,
  input  logic   [            NumVcs-1:0] owner_tail_held,
  // grant
  output logic                            grant_valid,
  output gx_vc_t                          grant_vc,
  output logic   [            NumVcs-1:0] grant_hot,
  // anchor state
  output logic   [            NumVcs-1:0] anchored,
  input  logic   [        NumBulkVcs-1:0] down_anchor_req,
  output logic   [        NumBulkVcs-1:0] up_anchor_req,
  output logic   [        NumBulkVcs-1:0] up_anchor_next,
  input  logic                            anchor_en,
  input  logic   [AnchorTimeoutWidth-1:0] anchor_timeout
);

  // First requester above the last granted index, wrapping around, as a one-hot mask
  function automatic logic [NumVcs-1:0] vc_rr_pick(logic [NumVcs-1:0] request, gx_vc_t last);
    logic [NumVcs-1:0] upper;
    for (int k = 0; k < NumVcs; k++) begin
      upper[k] = request[k] && (gx_vc_t'(k) > last);
    end
    if (|upper) return upper & (~upper + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  function automatic gx_vc_t vc_index(logic [NumVcs-1:0] onehot);
    gx_vc_t index;
    index = '0;
    for (int k = 0; k < NumVcs; k++) begin
      if (onehot[k]) index |= gx_vc_t'(k);
    end
    return index;
  endfunction

  // Critical round robin, index 0 is VC 0 and index 1 is VC 2
  logic   [1:0] crit_ready;
  logic         crit_last_q;
  logic         crit_pick;
  gx_vc_t       crit_vc;

  assign crit_ready = {ready[VcRespCrit], ready[VcReqCrit]};
  assign crit_pick  = crit_ready[1] && (!crit_ready[0] || !crit_last_q);
  assign crit_vc    = crit_pick ? VcRespCrit : VcReqCrit;

  // Round robin from LastVC
  gx_vc_t              last_vc_q;
  logic   [NumVcs-1:0] rr_hot;
  gx_vc_t              rr_vc;

  // Body flits of packets in progress go before new heads
  // Both searches run side by side and the body check only selects, to keep it out of
  // series with the round robin.
  logic   [NumVcs-1:0] body_ready;

  assign body_ready = ready & ~ready_head;
  assign rr_hot = (|body_ready) ? vc_rr_pick(body_ready, last_vc_q) : vc_rr_pick(ready, last_vc_q);
  assign rr_vc = vc_index(rr_hot);

  // Bulk VC views, index b is VC 2b+1
  logic [NumBulkVcs-1:0] bulk_ready;
  logic [NumBulkVcs-1:0] bulk_owned;
  logic [NumBulkVcs-1:0] bulk_tail_pending;
  logic [NumBulkVcs-1:0] bulk_stalled;
  logic [NumBulkVcs-1:0] bulk_tail_held;
  logic [NumBulkVcs-1:0] bulk_head_sent;
  logic [NumBulkVcs-1:0] bulk_tail_sent;

  always_comb begin
    for (int b = 0; b < NumBulkVcs; b++) begin
      bulk_ready[b]        = ready[2*b+1];
      bulk_owned[b]        = vc_owned[2*b+1];
      bulk_tail_pending[b] = ready[2*b+1] && ready_tail[2*b+1];
      bulk_stalled[b]      = !owner_valid[2*b+1] || !vc_credit_avail[2*b+1];
      bulk_tail_held[b]    = owner_tail_held[2*b+1];
      bulk_head_sent[b]    = grant_valid && grant_vc == gx_vc_t'(2 * b + 1) && ready_head[2*b+1];
      bulk_tail_sent[b]    = grant_valid && grant_vc == gx_vc_t'(2 * b + 1) && ready_tail[2*b+1];
    end
  end

  // Anchor state
  logic                            anchor_valid_q;
  logic                            anchor_index_q;
  logic                            last_anchor_q;
  logic   [AnchorTimeoutWidth-1:0] stall_count_q;
  logic   [        NumBulkVcs-1:0] blocked_q;
  logic   [        NumBulkVcs-1:0] head_sent_q;
  logic   [        NumBulkVcs-1:0] up_anchor_q;
  gx_vc_t                          anchor_vc;
  logic                            anchor_ready;

  // Anchor in force this cycle: the registered one, or a candidate from registered state
  // The tail check of a new anchor is left out here, because it depends on the input stage
  // picks that this very signal ranks. A tail favoured in its last cycle leaves anyway.
  logic   [        NumBulkVcs-1:0] early_cand;
  logic                            anchor_now;
  logic                            anchor_now_index;

  always_comb begin
    for (int b = 0; b < NumBulkVcs; b++) begin
      early_cand[b] = anchor_en && !anchor_valid_q && bulk_owned[b] && head_sent_q[b] &&
          !blocked_q[b] && (LastHop || down_anchor_req[b]);
    end
    anchor_now = anchor_valid_q || (|early_cand);
    anchor_now_index = anchor_valid_q ? anchor_index_q :
        early_cand[1] && (!early_cand[0] || !last_anchor_q);
  end

  assign anchor_vc    = {anchor_now_index, 1'b1};
  assign anchor_ready = anchor_now && bulk_ready[anchor_now_index];

  // Grant
  logic by_crit;
  logic by_anchor;
  logic by_rr;

  always_comb begin
    by_crit = |crit_ready;
    by_anchor = !by_crit && anchor_ready;
    by_rr = !by_crit && !by_anchor && (|ready);
    grant_valid = |ready;
    if (by_crit) grant_vc = crit_vc;
    else if (by_anchor) grant_vc = anchor_vc;
    else grant_vc = rr_vc;
  end

  // The same grant as a one-hot mask, formed without the index
  always_comb begin
    grant_hot = '0;
    if (by_crit) grant_hot[crit_vc] = 1'b1;
    else if (by_anchor) grant_hot = anchored;
    else if (by_rr) grant_hot = rr_hot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crit_last_q <= 1'b1;
      last_vc_q   <= gx_vc_t'(NumVcs - 1);
    end else begin
      if (by_crit) crit_last_q <= crit_pick;
      if (by_rr) last_vc_q <= rr_vc;
    end
  end

  // New anchor, the candidate after LastAnchor
  logic [NumBulkVcs-1:0] anchor_cand;
  logic                  anchor_set;
  logic                  anchor_set_index;

  always_comb begin
    for (int b = 0; b < NumBulkVcs; b++) begin
      anchor_cand[b] = (early_cand[b] || (LastHop && anchor_en && !anchor_valid_q &&
          !blocked_q[b] && bulk_head_sent[b])) && !bulk_tail_pending[b];
    end
    anchor_set       = |anchor_cand;
    anchor_set_index = anchor_cand[1] && (!anchor_cand[0] || !last_anchor_q);
  end

  // Release on tail, stall timeout or disable
  // A timeout setting of zero acts as one, so the first stalled cycle releases.
  logic [AnchorTimeoutWidth-1:0] stall_limit;
  logic                          anchor_stalled;
  logic                          anchor_timeout_hit;
  logic                          anchor_release;

  always_comb begin
    stall_limit = (anchor_timeout == '0) ? '0 : anchor_timeout - 1'b1;
    anchor_stalled = anchor_valid_q && bulk_stalled[anchor_index_q];
    anchor_timeout_hit = anchor_stalled && (stall_count_q >= stall_limit);
    anchor_release = anchor_valid_q &&
        (bulk_tail_sent[anchor_index_q] || anchor_timeout_hit || !anchor_en);
  end

  // Next anchor state
  logic                          anchor_valid_d;
  logic                          anchor_index_d;
  logic [AnchorTimeoutWidth-1:0] stall_count_d;
  logic [        NumBulkVcs-1:0] blocked_d;
  logic [        NumBulkVcs-1:0] head_sent_d;
  logic [        NumBulkVcs-1:0] up_anchor_d;

  always_comb begin
    anchor_valid_d = anchor_valid_q ? !anchor_release : anchor_set;
    anchor_index_d = anchor_valid_q ? anchor_index_q : anchor_set_index;
    if (anchor_stalled && !anchor_release) stall_count_d = stall_count_q + 1'b1;
    else stall_count_d = '0;
    for (int b = 0; b < NumBulkVcs; b++) begin
      blocked_d[b] = (blocked_q[b] && !bulk_tail_sent[b]) ||
          (anchor_timeout_hit && anchor_index_q == 1'(b));
      head_sent_d[b] = (head_sent_q[b] || bulk_head_sent[b]) && !bulk_tail_sent[b];
      up_anchor_d[b] = anchor_valid_d && anchor_index_d == 1'(b) && !bulk_tail_held[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_valid_q <= 1'b0;
      anchor_index_q <= 1'b0;
      last_anchor_q  <= 1'b1;
      stall_count_q  <= '0;
      blocked_q      <= '0;
      head_sent_q    <= '0;
      up_anchor_q    <= '0;
    end else begin
      anchor_valid_q <= anchor_valid_d;
      anchor_index_q <= anchor_index_d;
      if (anchor_set) last_anchor_q <= anchor_set_index;
      stall_count_q <= stall_count_d;
      blocked_q     <= blocked_d;
      head_sent_q   <= head_sent_d;
      up_anchor_q   <= up_anchor_d;
    end
  end

  always_comb begin
    anchored = '0;
    anchored[anchor_vc] = anchor_now;
  end

  assign up_anchor_req  = up_anchor_q;
  assign up_anchor_next = up_anchor_d;

`ifndef SYNTHESIS
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|ready) |-> grant_valid);

  a_grant_hot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_hot == (grant_valid ?
      NumVcs'(1) << grant_vc : '0));

  a_grant_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> ready[grant_vc]);

  a_grant_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> vc_credit_avail[grant_vc]);

  a_critical_first :
  assert property (@(posedge clk) disable iff (!rst_n) (|crit_ready) |-> gx_vc_is_crit(grant_vc));

  a_anchored_next :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_ready && !(|crit_ready) |->
      grant_vc == anchor_vc);

  a_body_before_head :
  assert property (@(posedge clk) disable iff (!rst_n) by_rr && (|body_ready) |->
      !ready_head[grant_vc]);

  a_anchored_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(anchored));

  a_anchor_owned_bulk :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_valid_q |->
      bulk_owned[anchor_index_q] && head_sent_q[anchor_index_q]);

  a_anchor_off_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !anchor_en |=> !anchor_valid_q);

  a_timeout_not_on_tail :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_timeout_hit |->
      !bulk_tail_sent[anchor_index_q]);

  for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
    a_up_anchor_only_anchored :
    assert property (@(posedge clk) disable iff (!rst_n) up_anchor_q[b] |->
        anchor_valid_q && anchor_index_q == 1'(b));

    a_head_sent_owned :
    assert property (@(posedge clk) disable iff (!rst_n) head_sent_q[b] |-> bulk_owned[b]);
  end
`endif

endmodule

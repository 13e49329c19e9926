// Local link between the tile's network interfaces and the router's local port
//
// The four packet streams share the router's local input through one injection
// scheduler that keeps a credit counter per VC and sends at most one flit a
// cycle, straight from the stream registers. Critical flits go first, then the
// bulk packet in progress, then a new bulk head. A response head may start
// beside a request that has no credit, and a one-flit request beside a response
// that has none. The router's local output goes to both receivers as it is.
module gx_local_link
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  // initiator streams, VC 0 and 1
  input  logic         [             1:0]                   init_inj_valid,
  input  gx_flit_ctl_t [             1:0]                   init_inj_ctl,
  input  logic         [             1:0][PayloadWidth-1:0] init_inj_payload,
  output logic         [             1:0]                   init_inj_ready,
  // target streams, VC 2 and 3
  input  logic         [             1:0]                   tgt_inj_valid,
  input  gx_flit_ctl_t [             1:0]                   tgt_inj_ctl,
  input  logic         [             1:0][PayloadWidth-1:0] tgt_inj_payload,
  output logic         [             1:0]                   tgt_inj_ready,
  // router local input
  output gx_flit_ctl_t                                      link_inj_ctl,
  output logic         [PayloadWidth-1:0]                   link_inj_payload,
  input  gx_link_rev_t                                      link_inj_rev,
  // router local output
  input  gx_flit_ctl_t                                      link_ej_ctl,
  input  logic         [PayloadWidth-1:0]                   link_ej_payload,
  output logic         [      NumVcs-1:0]                   link_ej_credit,
  // ejection to the target, which takes VC 0 and 1
  output gx_flit_ctl_t                                      tgt_ej_ctl,
  output logic         [PayloadWidth-1:0]                   tgt_ej_payload,
  input  logic         [      NumVcs-1:0]                   tgt_ej_credit,
  // ejection to the reorder buffer, which takes VC 2 and 3
  output gx_flit_ctl_t                                      rob_rsp_ctl,
  output logic         [PayloadWidth-1:0]                   rob_rsp_payload,
  input  logic         [      NumVcs-1:0]                   rob_rsp_credit
);

  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1);

  typedef logic [CountWidth-1:0] count_t;

  // Streams by VC
  logic         [NumVcs-1:0]                   stream_valid;
  gx_flit_ctl_t [NumVcs-1:0]                   stream_ctl;
  logic         [NumVcs-1:0][PayloadWidth-1:0] stream_payload;

  assign stream_valid = {tgt_inj_valid[1], tgt_inj_valid[0], init_inj_valid[1], init_inj_valid[0]};
  assign stream_ctl = {tgt_inj_ctl[1], tgt_inj_ctl[0], init_inj_ctl[1], init_inj_ctl[0]};
  assign stream_payload = {
    tgt_inj_payload[1], tgt_inj_payload[0], init_inj_payload[1], init_inj_payload[0]
  };

  // Credits and packets in progress. Whether a VC has a credit, and whether
  // it has them all, are kept as registers beside the count, because inj_ready
  // and the flit to the router's local input are decided late in the cycle.
  count_t [NumVcs-1:0] credits_q;
  count_t [NumVcs-1:0] credits_next;
  logic   [NumVcs-1:0] has_credit_q;
  logic   [NumVcs-1:0] all_credits_q;
  logic   [NumVcs-1:0] in_progress_q;
  logic   [NumVcs-1:0] has_credit;
  logic   [NumVcs-1:0] can_send;
  logic   [NumVcs-1:0] grant;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    assign has_credit[vc] = has_credit_q[vc];
    assign can_send[vc] = stream_valid[vc] &&
        (stream_ctl[vc].head ? all_credits_q[vc] : has_credit_q[vc]);

    always_comb begin
      credits_next[vc] = credits_q[vc];
      if (grant[vc] && !link_inj_rev.credit[vc]) credits_next[vc] = credits_q[vc] - 1'b1;
      else if (!grant[vc] && link_inj_rev.credit[vc]) credits_next[vc] = credits_q[vc] + 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits_q[vc]     <= count_t'(Cfg.VcDepth);
        has_credit_q[vc]  <= 1'b1;
        all_credits_q[vc] <= 1'b1;
      end else begin
        credits_q[vc]     <= credits_next[vc];
        has_credit_q[vc]  <= credits_next[vc] != '0;
        all_credits_q[vc] <= credits_next[vc] == count_t'(Cfg.VcDepth);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_progress_q[vc] <= 1'b0;
      end else if (grant[vc]) begin
        in_progress_q[vc] <= !stream_ctl[vc].tail;
      end
    end
  end

  // Injection scheduler
  logic crit_last_q;
  logic bulk_last_q;
  logic crit_grant;
  logic head_req_grant;
  logic head_rsp_grant;
  logic pick_crit_rsp;
  logic pick_head_rsp;
  logic req_anchored;

  // Critical round robin, VC 0 against VC 2
  assign crit_grant = can_send[VcReqCrit] || can_send[VcRespCrit];
  assign pick_crit_rsp = can_send[VcRespCrit] && (!can_send[VcReqCrit] || !crit_last_q);

  // New bulk heads, round robin when both may start. A read request is a
  // single flit, so it may also use a cycle in which the response in progress
  // has no credit without leaving a second packet open on the link.
  assign head_req_grant = can_send[VcReqBulk] && !in_progress_q[VcReqBulk] &&
      (!in_progress_q[VcRespBulk] || (!has_credit[VcRespBulk] && stream_ctl[VcReqBulk].tail));
  assign head_rsp_grant = can_send[VcRespBulk] && !in_progress_q[VcRespBulk] &&
      (!in_progress_q[VcReqBulk] || !has_credit[VcReqBulk]);
  assign pick_head_rsp = head_rsp_grant && (!head_req_grant || !bulk_last_q);

  // With both bulk packets in progress the response goes first, unless the
  // router asks for an anchor for the request alone. The request comes from
  // a register of the router and is used in the same cycle, because the
  // anchor chain grows by one hop a cycle and must not wait here.
  assign req_anchored = link_inj_rev.anchor_req[0] && !link_inj_rev.anchor_req[1];

  always_comb begin
    grant = '0;
    if (crit_grant) begin
      if (pick_crit_rsp) grant[VcRespCrit] = 1'b1;
      else grant[VcReqCrit] = 1'b1;
    end else if (in_progress_q[VcReqBulk] && can_send[VcReqBulk] && req_anchored) begin
      grant[VcReqBulk] = 1'b1;
    end else if (in_progress_q[VcRespBulk] && can_send[VcRespBulk]) begin
      grant[VcRespBulk] = 1'b1;
    end else if (in_progress_q[VcReqBulk] && can_send[VcReqBulk]) begin
      grant[VcReqBulk] = 1'b1;
    end else if (pick_head_rsp) begin
      grant[VcRespBulk] = 1'b1;
    end else if (head_req_grant) begin
      grant[VcReqBulk] = 1'b1;
    end
  end

  // The pointers name the stream granted last, 1 for the response VC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crit_last_q <= 1'b1;
      bulk_last_q <= 1'b1;
    end else begin
      if (grant[VcReqCrit] || grant[VcRespCrit]) crit_last_q <= grant[VcRespCrit];
      if (grant[VcReqBulk] && stream_ctl[VcReqBulk].head) bulk_last_q <= 1'b0;
      if (grant[VcRespBulk] && stream_ctl[VcRespBulk].head) bulk_last_q <= 1'b1;
    end
  end

  // Router local input
  always_comb begin
    link_inj_ctl     = '0;
    link_inj_payload = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (grant[vc]) begin
        link_inj_ctl       = stream_ctl[vc];
        link_inj_ctl.valid = 1'b1;
        link_inj_ctl.vc    = gx_vc_t'(vc);
        link_inj_payload   = stream_payload[vc];
      end
    end
  end

  assign init_inj_ready = grant[1:0];
  assign tgt_inj_ready  = grant[3:2];

  // Ejection. Both receivers see every flit and take their own VCs, so no
  // gate sits in the local link's small share of the ejection path.
  assign tgt_ej_ctl      = link_ej_ctl;
  assign rob_rsp_ctl     = link_ej_ctl;
  assign tgt_ej_payload  = link_ej_payload;
  assign rob_rsp_payload = link_ej_payload;
  assign link_ej_credit  = tgt_ej_credit | rob_rsp_credit;

`ifndef SYNTHESIS
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_check
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credits_q[vc] <= count_t'(Cfg.VcDepth));
    a_credit_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        has_credit_q[vc] == (credits_q[vc] != '0) &&
        all_credits_q[vc] == (credits_q[vc] == count_t'(Cfg.VcDepth)));
    a_credit_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_inj_rev.credit[vc] && !grant[vc] |-> credits_q[vc] < count_t'(Cfg.VcDepth));
    a_send_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n) grant[vc] |-> has_credit[vc]);
    a_head_with_full_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[vc] && stream_ctl[vc].head |-> credits_q[vc] == count_t'(Cfg.VcDepth));
    a_grant_valid :
    assert property (@(posedge clk) disable iff (!rst_n) grant[vc] |-> stream_valid[vc]);
    a_stream_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[vc] |-> stream_ctl[vc].valid && stream_ctl[vc].vc == gx_vc_t'(vc));
    a_stream_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[vc] && !grant[vc] |=> stream_valid[vc]);
    a_stream_stable :
    assert property (@(posedge clk) disable iff (!rst_n) stream_valid[vc] && !grant[vc] |=> $stable(
      stream_ctl[vc]
    ) && $stable(
      stream_payload[vc]
    ));
    a_stream_packet_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[vc] |-> stream_ctl[vc].head == !in_progress_q[vc]);
  end

  a_one_flit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  // Bulk heads and order
  a_bulk_req_head_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant[VcReqBulk] && stream_ctl[VcReqBulk].head |->
      !in_progress_q[VcRespBulk] || (stream_ctl[VcReqBulk].tail && !has_credit[VcRespBulk]));
  a_bulk_req_first_anchored :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant[VcReqBulk] && in_progress_q[VcRespBulk] && can_send[VcRespBulk] |->
      in_progress_q[VcReqBulk] && req_anchored);
  a_bulk_rsp_head_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant[VcRespBulk] && stream_ctl[VcRespBulk].head |->
      !in_progress_q[VcReqBulk] || !has_credit[VcReqBulk]);

  // Work conserving for critical flits
  a_crit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      can_send[VcReqCrit] || can_send[VcRespCrit] |-> grant[VcReqCrit] || grant[VcRespCrit]);

  a_ej_vc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(link_ej_ctl.valid));
  a_tgt_credit_bits :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_ej_credit[3:2] == '0);
  a_rob_credit_bits :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rsp_credit[1:0] == '0);
`endif

endmodule

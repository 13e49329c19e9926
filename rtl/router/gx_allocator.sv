// VC allocation and speculative input-first switch allocation for one router
//
// Every input port picks one of its requesting VCs by priority key and round robin, while
// one round-robin arbiter per output VC hands free output VCs to waiting heads. A
// speculative pick reaches its output port only if its head also won VC allocation in this
// cycle, and the link scheduler of each output port then grants one candidate.
module gx_allocator
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  // input VC fronts, [input port][vc]
  input  logic     [          NumPorts-1:0][    NumVcs-1:0] in_valid,
  input  logic     [          NumPorts-1:0][    NumVcs-1:0] in_head,
  input  logic     [          NumPorts-1:0][    NumVcs-1:0] in_tail,
  input  gx_port_e [          NumPorts-1:0][    NumVcs-1:0] in_route,
  input  logic     [          NumPorts-1:0][    NumVcs-1:0] in_active,
  input  logic     [          NumPorts-1:0][    NumVcs-1:0] in_tail_held,
  // output VC state, [output port][vc]
  input  logic     [          NumPorts-1:0][    NumVcs-1:0] out_credit_avail,
  input  logic     [          NumPorts-1:0][    NumVcs-1:0] out_vc_free,
  input  logic     [          NumPorts-1:0][    NumVcs-1:0] out_vc_owned,
  input  gx_port_e [          NumPorts-1:0][    NumVcs-1:0] out_vc_owner,
  // grants to the input units, [input port]
  output logic     [          NumPorts-1:0][    NumVcs-1:0] vc_alloc_grant,
  output logic     [          NumPorts-1:0]                 sw_grant_valid,
  output gx_vc_t   [          NumPorts-1:0]                 sw_grant_vc,
  output logic     [          NumPorts-1:0][    NumVcs-1:0] sw_grant_hot,
  // grants to the output units, [output port]
  output logic     [          NumPorts-1:0][    NumVcs-1:0] out_vc_alloc,
  output gx_port_e [          NumPorts-1:0][    NumVcs-1:0] out_vc_alloc_in,
  output logic     [          NumPorts-1:0]                 out_grant_valid,
  output gx_vc_t   [          NumPorts-1:0]                 out_grant_vc,
  output gx_port_e [          NumPorts-1:0]                 out_grant_in,
  output logic     [          NumPorts-1:0]                 out_grant_head,
  output logic     [          NumPorts-1:0]                 out_grant_tail,
  // anchor sideband
  input  logic     [          NumPorts-1:0][NumBulkVcs-1:0] down_anchor_req,
  output logic     [          NumPorts-1:0][NumBulkVcs-1:0] up_anchor_req,
  input  logic     [          NumPorts-1:0]                 anchor_en,
  input  logic     [AnchorTimeoutWidth-1:0]                 anchor_timeout
);

  typedef logic [NumPorts-1:0] port_mask_t;
  typedef logic [NumVcs-1:0] vc_mask_t;

  // First requester above the last granted index, wrapping around, as a one-hot mask
  function automatic port_mask_t rr_pick(port_mask_t request, gx_port_e last);
    port_mask_t upper;
    for (int k = 0; k < NumPorts; k++) begin
      upper[k] = request[k] && (k > int'(last));
    end
    if (|upper) return upper & (~upper + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  function automatic gx_port_e port_index(port_mask_t onehot);
    logic [2:0] index;
    index = '0;
    for (int k = 0; k < NumPorts; k++) begin
      if (onehot[k]) index |= 3'(k);
    end
    return gx_port_e'(index);
  endfunction

  // Route decode, [input port][vc][output port]
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0] route_hot;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int p = 0; p < NumPorts; p++) begin
          route_hot[i][v][p] = in_route[i][v] == gx_port_e'(p);
        end
      end
    end
  end

  // Switch requests and their priority keys
  vc_mask_t [NumPorts-1:0] anchored;
  vc_mask_t [NumPorts-1:0] req_nonspec;
  vc_mask_t [NumPorts-1:0] req_spec;
  vc_mask_t [NumPorts-1:0] key_anchored;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic credit;
        logic free;
        logic anchor;
        credit = 1'b0;
        free   = 1'b0;
        anchor = 1'b0;
        for (int p = 0; p < NumPorts; p++) begin
          credit |= route_hot[i][v][p] && out_credit_avail[p][v];
          free |= route_hot[i][v][p] && out_vc_free[p][v];
          anchor |= route_hot[i][v][p] && anchored[p][v];
        end
        req_nonspec[i][v]  = in_valid[i][v] && in_active[i][v] && credit;
        req_spec[i][v]     = in_valid[i][v] && in_head[i][v] && !in_active[i][v] && free;
        key_anchored[i][v] = req_nonspec[i][v] && anchor;
      end
    end
  end

  // Input stage, highest key first, then the class pointer
  // Each class has its own pointer. With one pointer over all four VCs, critical grants in
  // between bulk picks would keep sending the bulk pick back to the same bulk VC. Among
  // anchored or non-speculative bulk requests the input stays with the packet it granted
  // last, so two packets in progress on one input do not spread each other flit by flit.
  logic     [NumPorts-1:0] crit_last_q;
  logic     [NumPorts-1:0] bulk_last_q;
  vc_mask_t [NumPorts-1:0] pick_hot;
  gx_vc_t   [NumPorts-1:0] pick_vc;

  // Each key's pick is formed beside the others and the highest non-empty key selects one,
  // to keep the key decode out of series with the round robin.
  function automatic logic bulk_upper(vc_mask_t level, logic last, logic keep_last);
    if (keep_last) return last;
    return level[VcRespBulk] && (!level[VcReqBulk] || !last);
  endfunction

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      vc_mask_t request;
      vc_mask_t critical;
      logic     class_crit;
      logic     last_body;
      logic     crit_upper;
      logic     anchored_upper;
      logic     nonspec_upper;
      logic     spec_upper;
      logic     bulk_upper_pick;
      request = req_nonspec[i] | req_spec[i];
      for (int v = 0; v < NumVcs; v++) begin
        critical[v] = request[v] && gx_vc_is_crit(gx_vc_t'(v));
      end
      class_crit = |critical;

      // Two VCs per class, the upper one is VC 2 or VC 3. An anchored or non-speculative
      // bulk body flit of the VC granted last keeps the input.
      last_body = !in_head[i][{bulk_last_q[i], 1'b1}];
      crit_upper = critical[VcRespCrit] && (!critical[VcReqCrit] || !crit_last_q[i]);
      anchored_upper = bulk_upper(key_anchored[i], bulk_last_q[i],
                                  key_anchored[i][{bulk_last_q[i], 1'b1}] && last_body);
      nonspec_upper = bulk_upper(req_nonspec[i], bulk_last_q[i],
                                 req_nonspec[i][{bulk_last_q[i], 1'b1}] && last_body);
      spec_upper = bulk_upper(req_spec[i], bulk_last_q[i], 1'b0);

      // The one-hot pick is formed from the keys directly and the index is encoded from it.
      // The index selects the whole payload in the input unit, so its fan-out stays off
      // the path into the output stage.
      if (|key_anchored[i]) bulk_upper_pick = anchored_upper;
      else if (|req_nonspec[i]) bulk_upper_pick = nonspec_upper;
      else bulk_upper_pick = spec_upper;
      pick_hot[i][VcReqCrit] = critical[VcReqCrit] && !crit_upper;
      pick_hot[i][VcRespCrit] = crit_upper;
      pick_hot[i][VcReqBulk] = !class_crit && request[VcReqBulk] && !bulk_upper_pick;
      pick_hot[i][VcRespBulk] = !class_crit && request[VcRespBulk] && bulk_upper_pick;
      pick_vc[i] = {
        pick_hot[i][VcRespCrit] || pick_hot[i][VcRespBulk],
        pick_hot[i][VcReqBulk] || pick_hot[i][VcRespBulk]
      };
    end
  end

  // VC allocation, one arbiter per output VC over the input ports
  gx_port_e   [NumPorts-1:0][NumVcs-1:0] va_last_q;
  port_mask_t [NumPorts-1:0][NumVcs-1:0] va_grant_hot;

  always_comb begin
    vc_alloc_grant = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        port_mask_t request;
        for (int i = 0; i < NumPorts; i++) begin
          request[i] = req_spec[i][v] && route_hot[i][v][p];
        end
        va_grant_hot[p][v]    = rr_pick(request, va_last_q[p][v]);
        out_vc_alloc[p][v]    = |request;
        out_vc_alloc_in[p][v] = port_index(va_grant_hot[p][v]);
        for (int i = 0; i < NumPorts; i++) begin
          vc_alloc_grant[i][v] |= va_grant_hot[p][v][i];
        end
      end
    end
  end

  // Output stage candidates, [output port][vc][input port]
  port_mask_t [NumPorts-1:0][NumVcs-1:0] cand_hot;
  vc_mask_t   [NumPorts-1:0]             ready;
  vc_mask_t   [NumPorts-1:0]             ready_head;
  vc_mask_t   [NumPorts-1:0]             ready_tail;

  // A request is either speculative or not, so the pick's kind is that of its own VC. The
  // VC allocation term is then formed beside the input stage instead of after it.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int i = 0; i < NumPorts; i++) begin
          cand_hot[p][v][i] = pick_hot[i][v] && route_hot[i][v][p] &&
              (!req_spec[i][v] || va_grant_hot[p][v][i]);
        end
        ready[p][v]      = |cand_hot[p][v];
        ready_head[p][v] = 1'b0;
        ready_tail[p][v] = 1'b0;
        for (int i = 0; i < NumPorts; i++) begin
          ready_head[p][v] |= cand_hot[p][v][i] && in_head[i][v];
          ready_tail[p][v] |= cand_hot[p][v][i] && in_tail[i][v];
        end
      end
    end
  end

  // Owning input VC of each output VC
  // The tail check of the upstream request looks at the input VC that takes the output VC in
  // this cycle, because the last hop can anchor a packet in the cycle its VC is allocated.
  vc_mask_t [NumPorts-1:0]             owner_valid;
  vc_mask_t [NumPorts-1:0]             owner_tail_held;
  gx_port_e [NumPorts-1:0][NumVcs-1:0] next_owner;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        next_owner[p][v] = out_vc_alloc[p][v] ? out_vc_alloc_in[p][v] : out_vc_owner[p][v];
        owner_valid[p][v] = 1'b0;
        owner_tail_held[p][v] = 1'b0;
        for (int i = 0; i < NumPorts; i++) begin
          if (out_vc_owner[p][v] == gx_port_e'(i)) owner_valid[p][v] = in_valid[i][v];
          if (next_owner[p][v] == gx_port_e'(i)) owner_tail_held[p][v] = in_tail_held[i][v];
        end
      end
    end
  end

  // Output stage, one link scheduler per output port
  logic [NumPorts-1:0][NumBulkVcs-1:0] sched_up_anchor;
  logic [NumPorts-1:0][NumBulkVcs-1:0] sched_up_anchor_next;
  vc_mask_t [NumPorts-1:0] out_grant_hot;

  for (genvar p = 0; p < NumPorts; p++) begin : g_sched
    gx_link_sched #(
      .Cfg(Cfg),
      .LastHop(p == PortLocal)
    ) u_link_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (ready[p]),
      .ready_head     (ready_head[p]),
      .ready_tail     (ready_tail[p]),
      .vc_owned       (out_vc_owned[p]),
      .vc_credit_avail(out_credit_avail[p]),
      .owner_valid    (owner_valid[p]),
      .owner_tail_held(owner_tail_held[p]),
      .grant_valid    (out_grant_valid[p]),
      .grant_vc       (out_grant_vc[p]),
      .grant_hot      (out_grant_hot[p]),
      .anchored       (anchored[p]),
      .down_anchor_req(down_anchor_req[p]),
      .up_anchor_req  (sched_up_anchor[p]),
      .up_anchor_next (sched_up_anchor_next[p]),
      .anchor_en      (anchor_en[p]),
      .anchor_timeout (anchor_timeout)
    );
  end

  // Grants back to the input ports
  port_mask_t [NumPorts-1:0] grant_hot;

  always_comb begin
    sw_grant_valid = '0;
    for (int p = 0; p < NumPorts; p++) begin
      grant_hot[p] = '0;
      for (int v = 0; v < NumVcs; v++) begin
        grant_hot[p] |= cand_hot[p][v] & {NumPorts{out_grant_hot[p][v]}};
      end
      out_grant_in[p]   = port_index(grant_hot[p]);
      out_grant_head[p] = out_grant_valid[p] && ready_head[p][out_grant_vc[p]];
      out_grant_tail[p] = out_grant_valid[p] && ready_tail[p][out_grant_vc[p]];
      sw_grant_valid |= grant_hot[p];
    end
    for (int i = 0; i < NumPorts; i++) begin
      sw_grant_vc[i] = pick_vc[i];
    end
  end

  // The same grant per input VC, so that each VC's pop is one OR of the output grants
  always_comb begin
    sw_grant_hot = '0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int p = 0; p < NumPorts; p++) begin
          sw_grant_hot[i][v] |= cand_hot[p][v][i] && out_grant_hot[p][v];
        end
      end
    end
  end

  // Anchor requests to the input ports that own the anchored VCs
  // The schedulers' next requests are sent to the next owners and registered here, which
  // gives the same request as sending the registered ones to the registered owners. The
  // link then starts at a flop, because the upstream router reads it early in allocation.
  logic [NumPorts-1:0][NumBulkVcs-1:0] up_anchor_d;

  always_comb begin
    up_anchor_d = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int b = 0; b < NumBulkVcs; b++) begin
        for (int i = 0; i < NumPorts; i++) begin
          if (next_owner[p][2*b+1] == gx_port_e'(i)) begin
            up_anchor_d[i][b] |= sched_up_anchor_next[p][b];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_anchor_req <= '0;
    else up_anchor_req <= up_anchor_d;
  end

  // Round-robin pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crit_last_q <= '1;
      bulk_last_q <= '1;
      va_last_q   <= {(NumPorts * NumVcs) {PortLocal}};
    end else begin
      for (int i = 0; i < NumPorts; i++) begin
        if (sw_grant_hot[i][VcReqCrit] || sw_grant_hot[i][VcRespCrit]) begin
          crit_last_q[i] <= sw_grant_hot[i][VcRespCrit];
        end
        if (sw_grant_hot[i][VcReqBulk] || sw_grant_hot[i][VcRespBulk]) begin
          bulk_last_q[i] <= sw_grant_hot[i][VcRespBulk];
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (out_vc_alloc[p][v]) va_last_q[p][v] <= out_vc_alloc_in[p][v];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Each input gets at most one switch grant and each output VC at most one VC allocation
  for (genvar i = 0; i < NumPorts; i++) begin : g_assert_input
    logic [NumPorts-1:0] granting_outputs;
    always_comb begin
      for (int p = 0; p < NumPorts; p++) granting_outputs[p] = grant_hot[p][i];
    end

    a_input_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granting_outputs));

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_route_legal :
      assert property (@(posedge clk) disable iff (!rst_n) in_valid[i][v] |->
          in_route[i][v] <= PortLocal);

      a_idle_front_is_head :
      assert property (@(posedge clk) disable iff (!rst_n) in_valid[i][v] && !in_active[i][v] |->
          in_head[i][v]);

      a_spec_grant_with_vc_alloc :
      assert property (@(posedge clk) disable iff (!rst_n)
          sw_grant_valid[i] && sw_grant_vc[i] == gx_vc_t'(v) && !in_active[i][v] |->
          vc_alloc_grant[i][v] && out_vc_alloc[in_route[i][v]][v] &&
          out_vc_alloc_in[in_route[i][v]][v] == gx_port_e'(i));
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_assert_output
    a_output_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) out_grant_valid[p] |-> $onehot(
        grant_hot[p]
    ));

    a_grant_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) out_grant_valid[p] |->
        out_credit_avail[p][out_grant_vc[p]]);

    a_grant_route :
    assert property (@(posedge clk) disable iff (!rst_n) out_grant_valid[p] |->
        in_route[out_grant_in[p]][out_grant_vc[p]] == gx_port_e'(p));

    a_work_conserving :
    assert property (@(posedge clk) disable iff (!rst_n) (|ready[p]) |-> out_grant_valid[p]);

    a_anchor_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(anchored[p]));

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_candidate_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cand_hot[p][v]));

      a_vc_alloc_free :
      assert property (@(posedge clk) disable iff (!rst_n) out_vc_alloc[p][v] |->
          out_vc_free[p][v]);

    end

    a_anchor_bulk_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        !anchored[p][VcReqCrit] && !anchored[p][VcRespCrit]);

    for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
      a_anchor_owned :
      assert property (@(posedge clk) disable iff (!rst_n) anchored[p][2*b+1] |->
          out_vc_owned[p][2*b+1]);

      a_up_anchor_anchored :
      assert property (@(posedge clk) disable iff (!rst_n) sched_up_anchor[p][b] |->
          anchored[p][2*b+1]);
    end
  end

  // The registered routing matches the registered requests sent to the registered owners
  for (genvar i = 0; i < NumPorts; i++) begin : g_assert_routed
    for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
      logic routed;
      always_comb begin
        routed = 1'b0;
        for (int p = 0; p < NumPorts; p++) begin
          routed |= sched_up_anchor[p][b] && out_vc_owner[p][2*b+1] == gx_port_e'(i);
        end
      end

      a_up_anchor_routed :
      assert property (@(posedge clk) disable iff (!rst_n) up_anchor_req[i][b] == routed);
    end
  end

  // An input VC owns at most one output VC, so its anchor request has one source
  for (genvar i = 0; i < NumPorts; i++) begin : g_assert_up
    for (genvar b = 0; b < NumBulkVcs; b++) begin : g_bulk
      logic [NumPorts-1:0] sources;
      always_comb begin
        for (int p = 0; p < NumPorts; p++) begin
          sources[p] = sched_up_anchor[p][b] && out_vc_owner[p][2*b+1] == gx_port_e'(i);
        end
      end

      a_up_anchor_one_source :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sources));
    end
  end
`endif

endmodule

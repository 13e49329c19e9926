// Write tags and B channel of the reorder buffer
//
// Each AXI write burst takes one write tag, listed per ID in AW order. A tag is
// done when its write response arrives, or at once for a DECERR entry. The
// done list fronts are picked into a select register, critical first, and the
// selected response moves on into a two-entry output queue with its AXI ID
// looked up. The tag leaves its list when it enters the queue and is released
// at the B handshake.
module gx_rob_bchan
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumTags = Cfg.WriteTags,
  localparam int unsigned TagIndexWidth = (NumTags > 1) ? $clog2(NumTags) : 1,
  localparam int unsigned AxiIdWidth = Cfg.AxiIdWidth
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                                    enable,
  // AXI ID of every local ID
  input  logic [  Cfg.NumIds-1:0][AxiIdWidth-1:0] id_table,
  // write tag requests
  input  logic                                    wr_req_valid,
  output logic                                    wr_req_ready,
  input  logic [LocalIdWidth-1:0]                 wr_req_id,
  input  logic                                    wr_req_crit,
  input  logic                                    wr_req_decerr,
  output logic [    TagWidth-1:0]                 wr_req_tag,
  // write response from the network
  input  logic                                    resp_valid,
  input  logic [    TagWidth-1:0]                 resp_tag,
  input  logic [             1:0]                 resp_code,
  // AXI B
  output logic                                    b_valid,
  input  logic                                    b_ready,
  output logic [LocalIdWidth-1:0]                 b_id,
  output logic [  AxiIdWidth-1:0]                 b_axi_id,
  output logic [             1:0]                 b_resp
);

  localparam int unsigned CountWidth = $clog2(NumTags + 1);
  localparam int unsigned CritTags = NumTags / 8;
  localparam int unsigned OutDepth = 2;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef logic [TagIndexWidth-1:0] tag_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   axi_id;
    logic [LocalIdWidth-1:0] id;
    logic [1:0]              resp;
    tag_t                    tag;
  } out_t;

  logic                                     grant;
  tag_t                                     alloc_tag;
  logic [CountWidth-1:0]                    free_count;
  logic [   NumTags-1:0]                    tag_busy;
  logic [   NumTags-1:0]                    tag_head;
  logic [   NumTags-1:0]                    tag_has_next;
  logic [   NumTags-1:0][TagIndexWidth-1:0] tag_next;
  logic [   NumTags-1:0][ LocalIdWidth-1:0] tag_id;
  logic [   NumTags-1:0]                    done_q;
  logic [   NumTags-1:0]                    crit_q;
  logic [   NumTags-1:0][              1:0] resp_q;
  tag_t                                     resp_index;
  logic [   NumTags-1:0]                    sel_onehot_q;
  logic [   NumTags-1:0]                    pick_onehot;
  logic [   NumTags-1:0]                    next_onehot;
  logic [   NumTags-1:0]                    next_offer_q;
  logic [   NumTags-1:0]                    pick_req;
  logic                                     pick_valid;
  tag_t                                     pick_tag;
  logic                                     sel_valid_q;
  tag_t                                     sel_tag_q;
  logic                                     sel_load;
  logic                                     push;
  logic                                     pop;
  out_t                                     push_entry;
  out_t [  OutDepth-1:0]                    out_q;
  logic [  OutDepth-1:0]                    out_valid_q;
  out_t [  OutDepth-1:0]                    shifted;
  logic [  OutDepth-1:0]                    shifted_valid;

  // Requests, the last CritTags tags kept for critical writes
  assign wr_req_ready = enable && (wr_req_crit ? (free_count != '0) : (32'(free_count) > CritTags));
  assign grant = wr_req_valid && wr_req_ready;
  assign wr_req_tag = TagWidth'(alloc_tag);

  tag_t unused_next_tag;

  gx_rob_tags #(
    .NumTags(NumTags),
    .NumIds (Cfg.NumIds)
  ) u_tags (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (grant),
    .alloc_id     (wr_req_id),
    .alloc_tag    (alloc_tag),
    .next_tag     (unused_next_tag),
    .free_count   (free_count),
    .unlink_valid (push),
    .unlink_tag   (sel_tag_q),
    .release_valid(pop),
    .release_tag  (out_q[0].tag),
    .tag_busy     (tag_busy),
    .tag_head     (tag_head),
    .tag_has_next (tag_has_next),
    .tag_next     (tag_next),
    .tag_id       (tag_id)
  );

  // Response state per tag
  assign resp_index = tag_t'(resp_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      crit_q <= '0;
      resp_q <= '0;
    end else begin
      if (resp_valid) begin
        done_q[resp_index] <= 1'b1;
        resp_q[resp_index] <= resp_code;
      end
      if (grant) begin
        done_q[alloc_tag] <= wr_req_decerr;
        crit_q[alloc_tag] <= wr_req_crit;
        resp_q[alloc_tag] <= RespDecerr;
      end
    end
  end

  // Pick of the next response. The selected tag is still the front of its list
  // until it enters the output queue, so it is left out and the next tag of its
  // ID is offered in its place. The selection is also kept one-hot, which keeps
  // its decode off the picker's path.
  for (genvar tag = 0; tag < NumTags; tag++) begin : g_tag
    assign next_onehot[tag] = sel_valid_q && tag_has_next[sel_tag_q] &&
        tag_next[sel_tag_q] == tag_t'(tag);
  end

  assign pick_req = done_q & (tag_head | next_offer_q) & ~sel_onehot_q;

  // The follower is offered from a register. In the cycle after a new
  // selection it still names the follower of the tag before, which has
  // become its list front by then, or is the selected tag itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_offer_q <= '0;
    else next_offer_q <= next_onehot;
  end
  assign sel_load = !sel_valid_q || push;

  gx_rob_pick #(
    .Width(NumTags)
  ) u_pick (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (pick_req),
    .prio       (crit_q),
    .advance    (sel_load),
    .grant_valid (pick_valid),
    .grant_index (pick_tag),
    .grant_onehot(pick_onehot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q  <= 1'b0;
      sel_tag_q    <= '0;
      sel_onehot_q <= '0;
    end else if (sel_load) begin
      sel_valid_q  <= pick_valid;
      sel_tag_q    <= pick_tag;
      sel_onehot_q <= pick_onehot;
    end
  end

  // Output queue, its room from registers alone so BREADY only pops
  assign push = sel_valid_q && !out_valid_q[OutDepth-1];
  assign pop = out_valid_q[0] && b_ready;

  assign push_entry = '{
      axi_id: id_table[tag_id[sel_tag_q]],
      id: tag_id[sel_tag_q],
      resp: resp_q[sel_tag_q],
      tag: sel_tag_q
    };

  always_comb begin
    shifted       = out_q;
    shifted_valid = out_valid_q;
    if (pop) begin
      shifted[0]       = out_q[1];
      shifted_valid[0] = out_valid_q[1];
      shifted_valid[1] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= shifted_valid;
      if (push && !shifted_valid[0]) out_valid_q[0] <= 1'b1;
      else if (push) out_valid_q[1] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    out_q <= shifted;
    if (push && !shifted_valid[0]) out_q[0] <= push_entry;
    else if (push) out_q[1] <= push_entry;
  end

  assign b_valid  = out_valid_q[0];
  assign b_id     = out_q[0].id;
  assign b_axi_id = out_q[0].axi_id;
  assign b_resp   = out_q[0].resp;

`ifndef SYNTHESIS
  b_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> b_valid);

  b_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> $stable(
    {b_id, b_axi_id, b_resp}
  ));

  resp_for_outstanding_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid |-> 32'(resp_tag) < NumTags && tag_busy[resp_index] && !done_q[resp_index]);

  selected_is_front :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid_q |-> tag_busy[sel_tag_q] && tag_head[sel_tag_q] && done_q[sel_tag_q]);

  queue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q[1] |-> out_valid_q[0]);

  queued_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!out_valid_q[0] || tag_busy[out_q[0].tag]) && (!out_valid_q[1] || tag_busy[out_q[1].tag]));

  queued_id_matches_tag :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> tag_id[out_q[0].tag] == b_id);

  push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !out_valid_q[1]);

  selection_onehot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_onehot_q == (sel_valid_q ? NumTags'(1) << sel_tag_q : '0));

  // A response picked behind a full queue waits in the select register
  selected_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid_q && !push |=> sel_valid_q && $stable(
    sel_tag_q
  ));
`endif

endmodule

// Write tags and B channel of the reorder buffer
//
// Each AXI write burst takes one write tag, listed per ID in AW order. A tag is
// done when its write response arrives, or at once for a DECERR entry. B is a
// register loaded from the done list fronts, critical first, and the tag is
// released at the B handshake.
module gx_rob_bchan
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumTags = Cfg.WriteTags,
  localparam int unsigned TagIndexWidth = (NumTags > 1) ? $clog2(NumTags) : 1
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    enable,
  // write tag requests
  input  logic                    wr_req_valid,
  output logic                    wr_req_ready,
  input  logic [LocalIdWidth-1:0] wr_req_id,
  input  logic                    wr_req_crit,
  input  logic                    wr_req_decerr,
  output logic [    TagWidth-1:0] wr_req_tag,
  // write response from the network
  input  logic                    resp_valid,
  input  logic [    TagWidth-1:0] resp_tag,
  input  logic [             1:0] resp_code,
  // AXI B
  output logic                    b_valid,
  input  logic                    b_ready,
  output logic [LocalIdWidth-1:0] b_id,
  output logic [             1:0] b_resp
);

  localparam int unsigned CountWidth = $clog2(NumTags + 1);
  localparam int unsigned CritTags = NumTags / 8;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef logic [TagIndexWidth-1:0] tag_t;

  logic                                     grant;
  tag_t                                     alloc_tag;
  logic [CountWidth-1:0]                    free_count;
  logic                                     release_valid;
  logic [   NumTags-1:0]                    tag_busy;
  logic [   NumTags-1:0]                    tag_head;
  logic [   NumTags-1:0]                    tag_has_next;
  logic [   NumTags-1:0][TagIndexWidth-1:0] tag_next;
  logic [   NumTags-1:0][ LocalIdWidth-1:0] tag_id;
  logic [   NumTags-1:0]                    done_q;
  logic [   NumTags-1:0]                    crit_q;
  logic [   NumTags-1:0][              1:0] resp_q;
  tag_t                                     resp_index;
  logic [   NumTags-1:0]                    cur_onehot;
  logic [   NumTags-1:0]                    next_onehot;
  logic [   NumTags-1:0]                    pick_req;
  logic                                     pick_valid;
  tag_t                                     pick_tag;
  logic                                     load;
  tag_t                                     b_tag_q;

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
    .release_valid(release_valid),
    .release_tag  (b_tag_q),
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

  // Pick of the next response, the next one of the same ID included. The next
  // one is offered whether or not BREADY is high, because the pick is used only
  // on a load, which is also when the B register is released, so BREADY stays
  // out of the pick.
  for (genvar tag = 0; tag < NumTags; tag++) begin : g_tag
    assign cur_onehot[tag]  = b_valid && b_tag_q == tag_t'(tag);
    assign next_onehot[tag] = b_valid && tag_has_next[b_tag_q] && tag_next[b_tag_q] == tag_t'(tag);
  end

  assign pick_req = done_q & ((tag_head & ~cur_onehot) | next_onehot);
  assign load     = !b_valid || b_ready;

  gx_rob_pick #(
    .Width(NumTags)
  ) u_pick (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (pick_req),
    .prio       (crit_q),
    .advance    (load),
    .grant_valid(pick_valid),
    .grant_index(pick_tag)
  );

  // B register
  assign release_valid = b_valid && b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_tag_q <= '0;
      b_id    <= '0;
      b_resp  <= '0;
    end else if (load) begin
      b_valid <= pick_valid;
      if (pick_valid) begin
        b_tag_q <= pick_tag;
        b_id    <= tag_id[pick_tag];
        b_resp  <= resp_q[pick_tag];
      end
    end
  end

`ifndef SYNTHESIS
  b_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> b_valid);

  b_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> $stable(
    {b_id, b_resp}
  ));

  resp_for_outstanding_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid |-> 32'(resp_tag) < NumTags && tag_busy[resp_index] && !done_q[resp_index]);

  b_tag_is_front :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> tag_busy[b_tag_q] && tag_head[b_tag_q] && done_q[b_tag_q]);

  b_id_matches_tag :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> tag_id[b_tag_q] == b_id);
`endif

endmodule

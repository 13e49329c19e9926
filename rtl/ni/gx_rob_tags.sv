// Tag free list and per-ID tag lists of the reorder buffer
//
// Free tags sit in a FIFO whose entries reset to 0, 1, 2 and so on. A taken tag
// is appended to the list of its ID, and a list is kept as a next-tag table with
// a tail per ID and a head bit per tag, so both ends are reached without a
// search. Only the tag at the front of its list may leave it. A tag goes back
// to the free FIFO when it is released, which may be later than when it
// leaves its list, so that a response already queued keeps its tag busy.
module gx_rob_tags #(
  parameter int unsigned NumTags = 64,
  parameter int unsigned NumIds = 16,
  localparam int unsigned TagIndexWidth = (NumTags > 1) ? $clog2(NumTags) : 1,
  localparam int unsigned IdWidth = (NumIds > 1) ? $clog2(NumIds) : 1,
  localparam int unsigned CountWidth = $clog2(NumTags + 1)
) (
  input  logic                                        clk,
  input  logic                                        rst_n,
  // take a tag
  input  logic                                        alloc_valid,
  input  logic [      IdWidth-1:0]                    alloc_id,
  output logic [TagIndexWidth-1:0]                    alloc_tag,
  output logic [TagIndexWidth-1:0]                    next_tag,
  output logic [   CountWidth-1:0]                    free_count,
  // take the front tag off its list
  input  logic                                        unlink_valid,
  input  logic [TagIndexWidth-1:0]                    unlink_tag,
  // give back a tag that has left its list, at the latest in this cycle
  input  logic                                        release_valid,
  input  logic [TagIndexWidth-1:0]                    release_tag,
  // list state per tag
  output logic [      NumTags-1:0]                    tag_busy,
  output logic [      NumTags-1:0]                    tag_head,
  output logic [      NumTags-1:0]                    tag_has_next,
  output logic [      NumTags-1:0][TagIndexWidth-1:0] tag_next,
  output logic [      NumTags-1:0][      IdWidth-1:0] tag_id
);

  typedef logic [TagIndexWidth-1:0] tag_t;
  typedef logic [IdWidth-1:0] id_t;

  tag_t [NumIds-1:0] tail_q;
  logic [NumIds-1:0] nonempty_q;
  id_t               unlink_id;
  logic              unlink_only;
  logic              append_after_tail;

  // Free tags
  gx_rob_free #(
    .Entries(NumTags)
  ) u_free (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (alloc_valid),
    .front     (alloc_tag),
    .second    (next_tag),
    .give      (release_valid),
    .give_index(release_tag),
    .count     (free_count)
  );

  // An unlink that empties the list of the appending ID makes the new tag the head
  assign unlink_id         = tag_id[unlink_tag];
  assign unlink_only       = unlink_valid && !tag_has_next[unlink_tag];
  assign append_after_tail = nonempty_q[alloc_id] && !(unlink_only && unlink_id == alloc_id);

  // Lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q       <= '0;
      nonempty_q   <= '0;
      tag_busy     <= '0;
      tag_head     <= '0;
      tag_has_next <= '0;
      tag_next     <= '0;
      tag_id       <= '0;
    end else begin
      if (release_valid) tag_busy[release_tag] <= 1'b0;

      if (unlink_valid) begin
        tag_head[unlink_tag] <= 1'b0;
        if (tag_has_next[unlink_tag]) begin
          tag_head[tag_next[unlink_tag]] <= 1'b1;
        end else if (!(alloc_valid && alloc_id == unlink_id)) begin
          nonempty_q[unlink_id] <= 1'b0;
        end
      end

      if (alloc_valid) begin
        tag_busy[alloc_tag]     <= 1'b1;
        tag_has_next[alloc_tag] <= 1'b0;
        tag_id[alloc_tag]       <= alloc_id;
        tail_q[alloc_id]        <= alloc_tag;
        nonempty_q[alloc_id]    <= 1'b1;
        if (append_after_tail) begin
          tag_next[tail_q[alloc_id]]     <= alloc_tag;
          tag_has_next[tail_q[alloc_id]] <= 1'b1;
        end else begin
          tag_head[alloc_tag] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  alloc_from_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !tag_busy[alloc_tag]);

  logic [NumTags-1:0] unlinked_q;

  // Tags off their list and not yet released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlinked_q <= '0;
    end else begin
      if (unlink_valid) unlinked_q[unlink_tag] <= 1'b1;
      if (release_valid) unlinked_q[release_tag] <= 1'b0;
    end
  end

  unlink_front :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_valid |-> tag_busy[unlink_tag] && tag_head[unlink_tag] && !unlinked_q[unlink_tag]);

  release_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> tag_busy[release_tag] &&
      (unlinked_q[release_tag] || (unlink_valid && unlink_tag == release_tag)));

  unlinked_not_head :
  assert property (@(posedge clk) disable iff (!rst_n) (unlinked_q & tag_head) == '0);

  count_matches_busy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + $countones(
    tag_busy
  ) == NumTags);

  head_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_head & ~tag_busy) == '0);

  one_head_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
    tag_head
  ) == $countones(
    nonempty_q
  ));
`endif

endmodule

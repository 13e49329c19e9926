// Return-ID table of the target interface for one direction and class
//
// Each entry stands for one (source node, local ID) pair with transactions in
// flight and is the AXI ID at the port. A request takes the entry of its pair or
// the lowest free one when it is dispatched, and later appends its tracker to
// the entry's list, which the in-order responses of that ID retire from the
// front. For writes the entry also stays open from the first piece of a split
// burst to its last, and merges the BRESP of the pieces. A dispatch takes its
// entry a cycle later from a register, and the lookups compare with that
// register too, so a pair dispatched in one cycle finds its entry in the next.
// A read head on the ejection link has a lookup of its own beside the one of
// the buffer front.
module gx_tgt_idtable
  import gx_pkg::*;
#(
  parameter int unsigned Entries = 4,
  parameter int unsigned Trackers = 16,
  parameter int unsigned MaxCount = 64,
  parameter bit Write = 1'b0,
  parameter int unsigned TrackerWidth = (Trackers > 1) ? $clog2(Trackers) : 1,
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned SourceWidth = 2 * CoordWidth
) (
  input  logic                    clk,
  input  logic                    rst_n,
  // lookup of the pair at the front of the ejection buffer
  input  logic [ SourceWidth-1:0] lookup_source,
  input  logic [LocalIdWidth-1:0] lookup_id,
  output logic                    lookup_ok,
  output logic [  EntryWidth-1:0] lookup_entry,
  // lookup of a head on the ejection link, in parallel
  input  logic [ SourceWidth-1:0] link_source,
  input  logic [LocalIdWidth-1:0] link_id,
  output logic                    link_ok,
  output logic [  EntryWidth-1:0] link_entry,
  // dispatch of the front request or the link head, and which of the two
  // it would be, known before the dispatch itself
  input  logic                    alloc,
  input  logic                    alloc_link,
  input  logic                    alloc_last,
  // tracker of a request presented at the port
  input  logic                    append,
  input  logic [  EntryWidth-1:0] append_entry,
  input  logic [TrackerWidth-1:0] append_tracker,
  // oldest tracker of the ID that a response names
  input  logic [  EntryWidth-1:0] front_entry,
  output logic                    front_valid,
  output logic [TrackerWidth-1:0] front_tracker,
  // oldest tracker of another ID, read alone
  input  logic [  EntryWidth-1:0] peek_entry,
  output logic                    peek_valid,
  output logic [TrackerWidth-1:0] peek_tracker,
  // last response of that tracker
  input  logic                    retire,
  input  logic [             1:0] retire_resp,
  input  logic                    retire_last,
  output logic [             1:0] merged_resp,
  // entries in use
  output logic [    EntryWidth:0] used
);

  localparam int unsigned CountWidth = $clog2(MaxCount + 1);
  localparam int unsigned IndexWidth = (Trackers > 1) ? $clog2(Trackers) : 1;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [TrackerWidth-1:0] tracker_t;
  typedef logic [CountWidth-1:0] count_t;

  logic     [     Entries-1:0]                   valid_q;
  logic     [     Entries-1:0][ SourceWidth-1:0] source_q;
  logic     [     Entries-1:0][LocalIdWidth-1:0] id_q;
  count_t   [     Entries-1:0]                   count_q;
  logic     [     Entries-1:0]                   open_q;
  logic     [     Entries-1:0][             1:0] acc_q;
  logic     [     Entries-1:0]                   listed_q;
  tracker_t [     Entries-1:0]                   head_q;
  tracker_t [     Entries-1:0]                   tail_q;
  tracker_t [    Trackers-1:0]                   next_q;

  // Dispatch waiting to be taken up
  logic                                          pend_valid_q;
  entry_t                                        pend_entry_q;
  logic     [ SourceWidth-1:0]                   pend_source_q;
  logic     [LocalIdWidth-1:0]                   pend_id_q;
  logic                                          pend_last_q;

  // Lookups. A pair has one entry at most, and the entry being taken up
  // matches as well, so the entry found is the OR of the numbers that match.
  logic     [     Entries-1:0]                   hit;
  logic     [     Entries-1:0]                   found;
  logic                                          pend_hit;
  logic                                          any_hit;
  logic                                          any_free;
  entry_t                                        hit_entry;
  entry_t                                        free_entry;
  logic     [     Entries-1:0]                   link_found;
  logic                                          link_pend_hit;
  logic                                          link_any_hit;
  entry_t                                        link_hit_entry;

  always_comb begin
    pend_hit       = pend_valid_q && pend_source_q == lookup_source && pend_id_q == lookup_id;
    link_pend_hit  = pend_valid_q && pend_source_q == link_source && pend_id_q == link_id;
    hit_entry      = '0;
    link_hit_entry = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      logic pending;
      pending = pend_entry_q == entry_t'(entry);
      hit[entry] = valid_q[entry] && source_q[entry] == lookup_source && id_q[entry] == lookup_id;
      found[entry] = hit[entry] || (pend_hit && pending);
      link_found[entry] = (valid_q[entry] && source_q[entry] == link_source &&
                           id_q[entry] == link_id) || (link_pend_hit && pending);
      hit_entry = hit_entry | ({EntryWidth{found[entry]}} & entry_t'(entry));
      link_hit_entry = link_hit_entry | ({EntryWidth{link_found[entry]}} & entry_t'(entry));
    end
    any_hit      = |found;
    link_any_hit = |link_found;
    any_free     = 1'b0;
    free_entry   = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry] && !(pend_valid_q && pend_entry_q == entry_t'(entry))) begin
        any_free   = 1'b1;
        free_entry = entry_t'(entry);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q  <= 1'b0;
      pend_entry_q  <= '0;
      pend_source_q <= '0;
      pend_id_q     <= '0;
      pend_last_q   <= 1'b0;
    end else begin
      // The fields are taken in every cycle and count only with the valid
      // bit, so the late dispatch decision reaches that bit alone
      pend_valid_q  <= alloc;
      pend_entry_q  <= alloc_link ? link_entry : lookup_entry;
      pend_source_q <= alloc_link ? link_source : lookup_source;
      pend_id_q     <= alloc_link ? link_id : lookup_id;
      pend_last_q   <= alloc_last;
    end
  end

  assign lookup_ok     = any_hit || any_free;
  assign lookup_entry  = any_hit ? hit_entry : free_entry;
  // A head on the link is dispatched only while the table has a free entry,
  // so that the decision does not wait for the link's compare. The compare
  // only gives the entry of a pair that already has one.
  assign link_ok       = any_free;
  assign link_entry    = link_any_hit ? link_hit_entry : free_entry;

  // Front of the named ID
  assign front_valid   = listed_q[front_entry];
  assign front_tracker = head_q[front_entry];
  assign peek_valid    = listed_q[peek_entry];
  assign peek_tracker  = head_q[peek_entry];

  // DECERR over SLVERR over OKAY, with the codes in that order
  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  assign merged_resp = Write ? worst(acc_q[front_entry], retire_resp) : retire_resp;

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      source_q <= '0;
      id_q     <= '0;
      count_q  <= '0;
      open_q   <= '0;
      acc_q    <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        logic   take;
        logic   done;
        count_t count_next;
        logic   open_next;
        take       = pend_valid_q && pend_entry_q == entry_t'(entry);
        done       = retire && front_entry == entry_t'(entry);
        count_next = count_q[entry] + count_t'(take) - count_t'(done);
        open_next  = open_q[entry];
        if (Write && take) open_next = !pend_last_q;
        count_q[entry] <= count_next;
        open_q[entry]  <= open_next;
        if (take) begin
          valid_q[entry]  <= 1'b1;
          source_q[entry] <= pend_source_q;
          id_q[entry]     <= pend_id_q;
        end else if (count_next == '0 && !open_next) begin
          valid_q[entry] <= 1'b0;
        end
        if (Write && done) acc_q[entry] <= retire_last ? 2'b00 : merged_resp;
      end
    end
  end

  // Tracker lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      next_q   <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        logic add;
        logic pop;
        logic only;
        add  = append && append_entry == entry_t'(entry);
        pop  = retire && front_entry == entry_t'(entry);
        only = head_q[entry] == tail_q[entry];
        if (add) begin
          tail_q[entry] <= append_tracker;
          if (!listed_q[entry] || (pop && only)) head_q[entry] <= append_tracker;
          else if (pop) head_q[entry] <= next_q[head_q[entry][IndexWidth-1:0]];
          listed_q[entry] <= 1'b1;
        end else if (pop) begin
          head_q[entry] <= next_q[head_q[entry][IndexWidth-1:0]];
          if (only) listed_q[entry] <= 1'b0;
        end
      end
      if (append && listed_q[append_entry] &&
          !(retire && front_entry == append_entry && head_q[append_entry] == tail_q[append_entry])) begin
        next_q[tail_q[append_entry][IndexWidth-1:0]] <= append_tracker;
      end
    end
  end

  always_comb begin
    used = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      used = used + (EntryWidth + 1)'(valid_q[entry]);
    end
  end

`ifndef SYNTHESIS
  a_alloc_ok :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> (alloc_link ? link_ok : lookup_ok));
  a_retire_listed :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> front_valid);
  a_append_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      append |-> valid_q[append_entry] || (pend_valid_q && pend_entry_q == append_entry));
  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used <= (EntryWidth + 1)'(Entries));
  a_tracker_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      append |-> 32'(append_tracker) < (1 << IndexWidth));
  a_one_entry_per_pair :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(found) && $onehot0(link_found));
  a_pend_same_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pend_hit && |hit |-> hit[pend_entry_q]);

  for (genvar entry = 0; entry < Entries; entry++) begin : g_check
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[entry] <= count_t'(MaxCount));
    a_count_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire && front_entry == entry_t'(entry) |-> count_q[entry] != '0);
    a_count_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        pend_valid_q && pend_entry_q == entry_t'(entry) |-> count_q[entry] < count_t'(MaxCount));
    a_listed_valid :
    assert property (@(posedge clk) disable iff (!rst_n) listed_q[entry] |-> valid_q[entry]);
  end
`endif

endmodule

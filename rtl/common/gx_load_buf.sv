// Shift buffer that takes each load with a single flop
//
// Entries shift towards the head as in gx_head_buf, so the head and its valid
// bit are registers. Every free entry stores the input in every cycle and a
// load only sets the valid bit of the first free one, so a load that changes
// late in the cycle (a handshake cut by the other domain's reset) reaches one
// flop. fresh_q marks the entry that a load at the last edge filled or would
// have filled, and it is hidden and dropped once live has fallen since.
module gx_load_buf #(
  parameter int unsigned Depth = 2,
  parameter int unsigned Width = 8,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  live,
  input  logic [     Width-1:0] store_data,
  input  logic                  load,
  input  logic                  pop,
  output logic                  valid,
  output logic [     Width-1:0] head,
  output logic [CountWidth-1:0] count,
  output logic [CountWidth-1:0] held_count
);

  logic [Depth-1:0][Width-1:0] data_q;
  logic [Depth-1:0]            full_q;
  logic [Depth-1:0]            fresh_q;
  logic [Depth-1:0]            held;
  logic [Depth-1:0]            place_popped;
  logic [Depth-1:0]            place_stayed;

  // Entries left after the pop, and the first free one. The pop comes late,
  // after live has gone through the consumer, so the next state is worked
  // out for both outcomes and the pop only picks between them.
  assign held         = full_q & ~(fresh_q & {Depth{!live}});
  assign place_popped = ~(held >> 1) & ((held >> 1) + 1'b1);
  assign place_stayed = ~held & (held + 1'b1);

  // fresh_q leaves the load out. A cut load can then set the valid bit or
  // not, and the mark that drops it is set either way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q  <= '0;
      fresh_q <= Depth'(1);
    end else begin
      full_q  <= pop ? (held >> 1) | (place_popped & {Depth{load}}) : held | (place_stayed & {Depth{load}});
      fresh_q <= pop ? place_popped : place_stayed;
    end
  end

  // Data registers are not reset, the valid bits cover them. Every entry
  // that is free after this cycle's pop stores the input, so the pop, which
  // can come late, only picks between two values at each entry.
  always_ff @(posedge clk) begin
    for (int index = 0; index < Depth - 1; index++) begin
      if (pop) data_q[index] <= full_q[index+1] ? data_q[index+1] : store_data;
      else if (!full_q[index]) data_q[index] <= store_data;
    end
    if (pop || !full_q[Depth-1]) data_q[Depth-1] <= store_data;
  end

  // Room and READY come from the full count, which keeps live off those
  // paths. The two counts differ only while live is low, and the port side
  // is in its reset then.
  always_comb begin
    count      = '0;
    held_count = '0;
    for (int index = 0; index < Depth; index++) begin
      count      = count + CountWidth'(full_q[index]);
      held_count = held_count + CountWidth'(held[index]);
    end
  end

  assign valid = held[0];
  assign head  = data_q[0];

`ifndef SYNTHESIS
  logic [Depth-1:0] below_fresh;
  logic [Depth-1:0] fresh_after_pop;
  logic [Depth-1:0] held_after_pop;

  assign below_fresh     = fresh_q - 1'b1;
  assign fresh_after_pop = pop ? fresh_q >> 1 : fresh_q;
  assign held_after_pop  = pop ? held >> 1 : held;

  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !full_q[Depth-1] || pop);
  a_load_live :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> live);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);
  a_packed_to_head :
  assert property (@(posedge clk) disable iff (!rst_n) (full_q & (full_q + 1'b1)) == '0);
  a_held_packed :
  assert property (@(posedge clk) disable iff (!rst_n) (held & (held + 1'b1)) == '0);

  // The mark is the last full entry or the first free one, and none only
  // when every entry is full
  a_fresh_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(fresh_q) && (below_fresh & ~full_q) == '0 &&
      (full_q & ~(fresh_q | below_fresh)) == '0);

  // A full entry is marked only if it was filled at the last edge, and a
  // load always is
  a_fresh_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (fresh_q & full_q) == (full_q & ~$past(held_after_pop)));
  a_fresh_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) load |=> (fresh_q & full_q) != '0);

  // Nothing loaded at the edge before live fell is kept past the next one
  a_fresh_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      !live |=> (full_q & $past(fresh_after_pop)) == '0);

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !pop |=> valid && $stable(head));
`endif

endmodule

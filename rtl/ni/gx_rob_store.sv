// Data slots of the reorder buffer: free list, per-tag slot chains, data RAM
//
// An arriving beat takes the slot at the front of the free FIFO, is written
// into the RAM there, and is appended to its tag's chain through the next-slot
// table. A read takes the front slot of a tag's chain, returns it to the free
// FIFO and yields the word one cycle later. A beat is readable from the cycle
// after its write, so the RAM never sees a read and a write of one slot together.
module gx_rob_store
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumTags = Cfg.ReadTags,
  localparam int unsigned TagIndexWidth = (NumTags > 1) ? $clog2(NumTags) : 1,
  localparam int unsigned DataWidth = Cfg.FlitWidth + 2
) (
  input  logic                     clk,
  input  logic                     rst_n,
  // arriving beat
  input  logic                     wr_valid,
  input  logic [TagIndexWidth-1:0] wr_tag,
  input  logic [    DataWidth-1:0] wr_data,
  // read of a tag's oldest beat, data in the next cycle
  input  logic                     rd_valid,
  input  logic [TagIndexWidth-1:0] rd_tag,
  output logic [    DataWidth-1:0] rd_data,
  // tags with at least one beat stored
  output logic [      NumTags-1:0] tag_has_beat
);

  localparam int unsigned NumSlots = Cfg.RobSlots;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned SlotCountWidth = $clog2(NumSlots + 1);
  localparam int unsigned BeatCountWidth = $clog2(MaxPacketBeats + 1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SlotCountWidth-1:0] slot_count_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;

  slot_count_t                free_count;
  slot_t       [NumSlots-1:0] next_slot_q;
  slot_t       [ NumTags-1:0] head_slot_q;
  slot_t       [ NumTags-1:0] tail_slot_q;
  beat_count_t [ NumTags-1:0] beats_q;
  slot_t                      new_slot;
  slot_t                      rd_slot;
  slot_t                      rd_next_slot;
  logic                       rd_takes_only;
  logic                       wr_links;

  // Free slots
  slot_t                      unused_second_slot;

  gx_rob_free #(
    .Entries(NumSlots)
  ) u_free (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (wr_valid),
    .front     (new_slot),
    .second    (unused_second_slot),
    .give      (rd_valid),
    .give_index(rd_slot),
    .count     (free_count)
  );

  assign rd_slot       = head_slot_q[rd_tag];
  assign rd_next_slot  = next_slot_q[rd_slot];
  assign rd_takes_only = rd_valid && (beats_q[rd_tag] == beat_count_t'(1));

  // The tail of an empty chain may already belong to another tag, so it is not linked
  assign wr_links      = wr_valid && beats_q[wr_tag] != '0 && !(rd_takes_only && rd_tag == wr_tag);

  // Chains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_slot_q <= '0;
      tail_slot_q <= '0;
      beats_q     <= '0;
    end else begin
      for (int tag = 0; tag < NumTags; tag++) begin
        if (wr_valid && wr_tag == TagIndexWidth'(tag) && !(rd_valid && rd_tag == wr_tag)) begin
          beats_q[tag] <= beats_q[tag] + 1'b1;
        end else if (rd_valid && rd_tag == TagIndexWidth'(tag) && !(wr_valid && wr_tag == rd_tag)) begin
          beats_q[tag] <= beats_q[tag] - 1'b1;
        end
      end

      if (rd_valid) head_slot_q[rd_tag] <= rd_next_slot;

      // Written after the read update so that an empty chain starts here
      if (wr_valid) begin
        tail_slot_q[wr_tag] <= new_slot;
        if (!wr_links) head_slot_q[wr_tag] <= new_slot;
      end
    end
  end

  // Chain links are only read behind a stored beat, so they need no reset
  always_ff @(posedge clk) begin
    if (wr_links) next_slot_q[tail_slot_q[wr_tag]] <= new_slot;
  end

  // Kept as a register beside the counts, because the R channel's picker
  // starts from it
  logic [NumTags-1:0] has_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_beat_q <= '0;
    end else begin
      for (int tag = 0; tag < NumTags; tag++) begin
        if (wr_valid && wr_tag == TagIndexWidth'(tag)) has_beat_q[tag] <= 1'b1;
        else if (rd_takes_only && rd_tag == TagIndexWidth'(tag)) has_beat_q[tag] <= 1'b0;
      end
    end
  end

  assign tag_has_beat = has_beat_q;

  gx_ram_1r1w #(
    .Depth(NumSlots),
    .Width(DataWidth)
  ) u_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_valid),
    .wr_addr(new_slot),
    .wr_data(wr_data),
    .rd_en  (rd_valid),
    .rd_addr(rd_slot),
    .rd_data(rd_data)
  );

`ifndef SYNTHESIS
  logic [NumSlots-1:0] slot_used_q;

  // Shadow of which slots hold a beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
    end else begin
      if (rd_valid) slot_used_q[rd_slot] <= 1'b0;
      if (wr_valid) slot_used_q[new_slot] <= 1'b1;
    end
  end

  function automatic int unsigned stored_beats(beat_count_t [NumTags-1:0] beats);
    int unsigned sum = 0;
    for (int i = 0; i < NumTags; i++) sum += 32'(beats[i]);
    return sum;
  endfunction

  function automatic logic [NumTags-1:0] beats_zero(beat_count_t [NumTags-1:0] beats);
    logic [NumTags-1:0] zero;
    for (int i = 0; i < NumTags; i++) zero[i] = beats[i] == '0;
    return zero;
  endfunction

  write_has_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> free_count != '0);

  write_takes_unused_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !slot_used_q[new_slot]);

  read_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> tag_has_beat[rd_tag]);

  read_frees_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> slot_used_q[rd_slot]);

  chain_under_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> beats_q[wr_tag] < beat_count_t'(MaxPacketBeats));

  has_beat_follows_counts :
  assert property (@(posedge clk) disable iff (!rst_n) has_beat_q == ~beats_zero(beats_q));

  free_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= slot_count_t'(NumSlots));

  slots_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + stored_beats(
    beats_q
  ) == NumSlots && $countones(
    slot_used_q
  ) == stored_beats(
    beats_q
  ));
`endif

endmodule

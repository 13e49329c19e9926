// Response staging ring of one class
//
// A read takes a run of slots from the allocation pointer when its AR is
// presented. Slots are released one by one as the response packet is read out,
// in any order across packets, and the free pointer follows the released slots
// at one a cycle, so the room is what lies between the two pointers. The room
// is kept in a register of its own.
module gx_tgt_ring
  import gx_pkg::*;
#(
  parameter int unsigned Slots = 16,
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1,
  localparam int unsigned CountWidth = $clog2(Slots + 1),
  localparam int unsigned BeatsWidth = $clog2(MaxPacketBeats + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  alloc,
  input  logic [BeatsWidth-1:0] alloc_beats,
  output logic [ SlotWidth-1:0] alloc_base,
  input  logic                  release_valid,
  input  logic [ SlotWidth-1:0] release_slot,
  output logic [CountWidth-1:0] room
);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  slot_t                alloc_q;
  slot_t                free_q;
  count_t               used_q;
  count_t               used_next;
  count_t               room_q;
  logic   [  Slots-1:0] released_q;
  logic                 advance;
  logic   [SlotWidth:0] alloc_sum;

  if (Slots < MaxPacketBeats) begin : g_size_check
    $error("Ring of %0d slots cannot hold a %0d-beat packet", Slots, MaxPacketBeats);
  end

  always_comb begin
    advance = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (free_q == slot_t'(slot)) advance = released_q[slot];
    end
  end

  assign alloc_sum = (SlotWidth + 1)'(32'(alloc_q) + 32'(alloc_beats));
  assign used_next = used_q + (alloc ? count_t'(alloc_beats) : '0) - count_t'(advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q    <= '0;
      free_q     <= '0;
      used_q     <= '0;
      room_q     <= count_t'(Slots);
      released_q <= '0;
    end else begin
      if (alloc) begin
        alloc_q <= (alloc_sum >= (SlotWidth + 1)'(Slots)) ? slot_t'(alloc_sum - (SlotWidth + 1)'(Slots))
                                                          : slot_t'(alloc_sum);
      end
      if (advance) free_q <= (free_q == slot_t'(Slots - 1)) ? '0 : free_q + 1'b1;
      used_q <= used_next;
      room_q <= count_t'(Slots) - used_next;
      for (int slot = 0; slot < Slots; slot++) begin
        if (release_valid && release_slot == slot_t'(slot)) released_q[slot] <= 1'b1;
        else if (advance && free_q == slot_t'(slot)) released_q[slot] <= 1'b0;
      end
    end
  end

  assign alloc_base = alloc_q;
  assign room       = room_q;

`ifndef SYNTHESIS
  a_alloc_fits :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> 32'(alloc_beats) <= 32'(room));
  a_alloc_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> alloc_beats != '0 && alloc_beats <= BeatsWidth'(MaxPacketBeats));
  a_room_used :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(room_q) + 32'(used_q) == Slots);
  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= count_t'(Slots));
  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !released_q[release_slot]);
  a_release_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> used_q != '0);
`endif

endmodule

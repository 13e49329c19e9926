// Per-ID queues of burst state for the read converters
//
// Every accepted read burst is appended to the queue of its ID, kept as a
// linked list in a small pool of entries. Free entries come from a counter of
// never-used ones and then from a FIFO of released ones, so a push writes an
// entry known from registers. The state of each queue's head burst is also held
// in a register of its own, so that a response beat reads and updates it
// through the queue select alone, and a pop loads the next burst's state from
// the pool. With Cam set, IDs of KeyWidth bits are mapped to NumSlots queues by
// comparison. Otherwise the low ID bits select the queue directly, and a higher
// ID has no queue. With LookStage set, the lookup of look_key is registered
// when look_load is high, and the outputs and the update of a cycle work on
// the key looked up before. A flush empties every queue.
module gx_conv_track #(
  parameter int unsigned KeyWidth = 8,
  parameter int unsigned NumSlots = 16,
  parameter bit Cam = 1'b1,
  parameter int unsigned Depth = 32,
  parameter int unsigned InfoWidth = 41,
  // Where the pool finds each info bit: PoolKeep (stored), the index of a
  // stored bit that it is always pushed equal to, or PoolZero (always 0)
  parameter logic [InfoWidth-1:0][7:0] PoolSource = '1,
  // Without info the queues keep only their order, and the info outputs read 0
  parameter bit HasInfo = 1'b1,
  parameter bit LookStage = 1'b0,
  localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1,
  localparam int unsigned EntryWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                flush,
  // new burst
  input  logic                                push_valid,
  output logic                                push_ready,
  input  logic [ KeyWidth-1:0]                push_key,
  input  logic [InfoWidth-1:0]                push_info,
  // response lookup
  input  logic                                look_load,
  input  logic [ KeyWidth-1:0]                look_key,
  output logic                                look_hit,
  output logic [SlotWidth-1:0]                look_slot,
  output logic [InfoWidth-1:0]                look_info,
  // head state of every queue
  output logic [ NumSlots-1:0][InfoWidth-1:0] head_info,
  // head update or pop of the looked-up queue
  input  logic                                update,
  input  logic                                pop,
  // the pop as the looked-up queue's next value sees it, which may assume
  // that the queue is written at all
  input  logic                                pop_pick,
  input  logic [InfoWidth-1:0]                update_info,
  // the lowest queue that holds a burst
  output logic                                first_valid,
  output logic [ KeyWidth-1:0]                first_key
);

  localparam logic [7:0] PoolKeep = 8'hff;
  localparam logic [7:0] PoolZero = 8'hfe;
  localparam int unsigned FreeCountWidth = $clog2(Depth + 1);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [FreeCountWidth-1:0] free_count_t;

  // Pool layout
  function automatic int unsigned pool_stored();
    int unsigned count = 0;
    for (int bit_index = 0; bit_index < InfoWidth; bit_index++) begin
      if (PoolSource[bit_index] == PoolKeep) count++;
    end
    return count;
  endfunction

  function automatic bit pool_sources_ok();
    for (int bit_index = 0; bit_index < InfoWidth; bit_index++) begin
      if (PoolSource[bit_index] != PoolKeep && PoolSource[bit_index] != PoolZero &&
          (int'(PoolSource[bit_index]) >= InfoWidth ||
           PoolSource[int'(PoolSource[bit_index])] != PoolKeep)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  localparam bit PoolEmpty = !HasInfo || pool_stored() == 0;
  localparam int unsigned PoolWidth = PoolEmpty ? 1 : pool_stored();

  if (!pool_sources_ok() || InfoWidth > 250) begin : g_pool_check
    $error("every copied info bit must name a stored bit");
  end

  function automatic logic [PoolWidth-1:0] to_pool(logic [InfoWidth-1:0] info);
    logic        [PoolWidth-1:0] entry;
    int unsigned                 next;
    entry = '0;
    next  = 0;
    for (int bit_index = 0; bit_index < InfoWidth; bit_index++) begin
      if (PoolSource[bit_index] == PoolKeep) begin
        entry[next] = info[bit_index];
        next++;
      end
    end
    return entry;
  endfunction

  function automatic logic [InfoWidth-1:0] from_pool(logic [PoolWidth-1:0] entry);
    logic        [InfoWidth-1:0] info;
    int unsigned                 next;
    info = '0;
    next = 0;
    for (int bit_index = 0; bit_index < InfoWidth; bit_index++) begin
      if (PoolSource[bit_index] == PoolKeep) begin
        info[bit_index] = entry[next];
        next++;
      end
    end
    for (int bit_index = 0; bit_index < InfoWidth; bit_index++) begin
      if (PoolSource[bit_index] != PoolKeep && PoolSource[bit_index] != PoolZero) begin
        info[bit_index] = info[int'(PoolSource[bit_index])];
      end
    end
    return info;
  endfunction

  function automatic logic [SlotWidth-1:0] slot_index(logic [NumSlots-1:0] one_hot);
    logic [SlotWidth-1:0] index;
    index = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (one_hot[s]) index = index | SlotWidth'(s);
    end
    return index;
  endfunction

  function automatic entry_t entry_step(entry_t entry);
    return (entry == entry_t'(Depth - 1)) ? '0 : entry + 1'b1;
  endfunction

  // Entry pool
  logic        [   Depth-1:0][PoolWidth-1:0] entry_info_q;
  entry_t      [   Depth-1:0]                entry_next_q;

  // Free entries
  entry_t                                    fresh_q;
  logic                                      fresh_left_q;
  entry_t      [   Depth-1:0]                free_q;
  entry_t                                    free_rd_q;
  entry_t                                    free_wr_q;
  free_count_t                               free_count_q;

  // Queues
  logic        [NumSlots-1:0]                slot_used_q;
  logic        [NumSlots-1:0][ KeyWidth-1:0] slot_key_q;
  entry_t      [NumSlots-1:0]                slot_head_q;
  entry_t      [NumSlots-1:0]                slot_tail_q;
  logic        [NumSlots-1:0][InfoWidth-1:0] slot_info_q;
  entry_t      [NumSlots-1:0]                slot_next_q;

  logic                                      alloc_ok;
  entry_t                                    alloc_entry;
  logic        [NumSlots-1:0]                key_match;
  logic                                      push_hit;
  logic        [NumSlots-1:0]                push_match;
  logic                                      push_new_ok;
  logic        [NumSlots-1:0]                push_new;
  logic        [NumSlots-1:0]                slot_single;
  logic        [NumSlots-1:0]                slot_looked;
  logic        [KeyWidth-1:0]                looked_key;
  entry_t                                    push_tail;
  logic                                      push_fire;
  logic                                      push_take;
  logic                                      pop_take;
  logic                                      pop_fire;
  entry_t                                    head;
  logic                                      single;
  logic                                      push_same;
  entry_t                                    next_head;
  logic                                      slot_freed;

  // Next free entry, from registers
  assign alloc_ok    = fresh_left_q || free_count_q != '0;
  assign alloc_entry = fresh_left_q ? fresh_q : free_q[free_rd_q];

  // Slot selection. The push side works on one bit a slot, so that the
  // comparison reaches each queue's registers through an AND alone.
  if (Cam) begin : g_cam
    always_comb begin
      for (int s = 0; s < NumSlots; s++) begin
        key_match[s]  = slot_used_q[s] && slot_key_q[s] == look_key;
        push_match[s] = slot_used_q[s] && slot_key_q[s] == push_key;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_key_q <= '0;
      end else begin
        for (int s = 0; s < NumSlots; s++) begin
          if (push_take && push_new[s]) slot_key_q[s] <= push_key;
        end
      end
    end

    // Lowest free queue
    assign push_new    = ~slot_used_q & (slot_used_q + 1'b1);
    assign push_new_ok = slot_used_q != '1;
  end else begin : g_direct
    // An ID beyond the slots has nothing queued
    always_comb begin
      for (int s = 0; s < NumSlots; s++) begin
        key_match[s]  = slot_used_q[s] && look_key == KeyWidth'(s);
        push_match[s] = slot_used_q[s] && push_key[SlotWidth-1:0] == SlotWidth'(s);
        push_new[s]   = !slot_used_q[s] && push_key[SlotWidth-1:0] == SlotWidth'(s);
      end
    end

    assign push_new_ok = 1'b1;

    // The slot is the key, so no key is stored
    assign slot_key_q  = '0;
  end

  // Lowest queue in use
  always_comb begin
    first_valid = 1'b0;
    first_key   = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_used_q[s]) begin
        first_valid = 1'b1;
        first_key   = Cam ? slot_key_q[s] : KeyWidth'(s);
      end
    end
  end

  always_comb begin
    push_tail = '0;
    for (int s = 0; s < NumSlots; s++) begin
      slot_single[s] = slot_head_q[s] == slot_tail_q[s];
      slot_looked[s] = look_slot == SlotWidth'(s);
      if (push_match[s]) push_tail = push_tail | slot_tail_q[s];
    end
  end

  // A push must come with push_ready, which the callers count ahead, so the
  // comparison of the push key reaches only the queue registers
  assign push_hit = push_match != '0;
  assign push_ready = alloc_ok && (push_hit || push_new_ok);
  assign push_fire = push_valid && !flush;
  assign pop_fire = look_hit && pop && !flush;
  assign push_take = push_valid;
  assign pop_take = look_hit && pop;

  assign head = slot_head_q[look_slot];
  assign next_head = slot_next_q[look_slot];
  assign look_info = slot_info_q[look_slot];
  assign head_info = slot_info_q;
  assign single = head == slot_tail_q[look_slot];
  assign push_same   = push_fire && look_hit &&
      (Cam ? push_key == looked_key : push_key[SlotWidth-1:0] == look_slot);
  assign slot_freed = pop_fire && single && !push_same;

  // Lookup
  if (LookStage) begin : g_look_stage
    logic [ NumSlots-1:0] match_q;
    logic                 hit_q;
    logic [SlotWidth-1:0] slot_q;
    logic [ KeyWidth-1:0] key_q;
    logic [ NumSlots-1:0] match_base;
    logic [ NumSlots-1:0] match_next;
    logic [ NumSlots-1:0] opened;
    logic [ KeyWidth-1:0] key;

    assign key        = look_load ? look_key : key_q;
    assign match_base = look_load ? key_match : match_q;

    // The registered match must follow the slots. A queue emptied by this
    // cycle's pop loses its key, and a queue opened by this cycle's push for
    // the same key gains it. Head state needs no bypass, because it is read
    // from the head registers after the lookup.
    always_comb begin
      opened     = push_new & {NumSlots{push_fire && push_key == key && match_base == '0}};
      match_next = (match_base & ~(match_q &{NumSlots{slot_freed}})) | opened;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        match_q <= '0;
        hit_q   <= 1'b0;
        slot_q  <= '0;
        key_q   <= '0;
      end else if (flush) begin
        match_q <= '0;
        hit_q   <= 1'b0;
        key_q   <= key;
      end else begin
        match_q <= match_next;
        hit_q   <= match_next != '0;
        slot_q  <= slot_index(match_next);
        key_q   <= key;
      end
    end

    assign look_hit   = hit_q;
    assign look_slot  = slot_q;
    assign looked_key = key_q;
  end else if (Cam) begin : g_look_cam
    logic unused_load;
    assign unused_load = look_load;
    assign look_hit    = key_match != '0;
    assign look_slot   = slot_index(key_match);
    assign looked_key  = look_key;
  end else begin : g_look_direct
    logic unused_load;
    assign unused_load = look_load;
    assign look_slot   = SlotWidth'(look_key);
    assign look_hit    = slot_used_q[look_slot] && (look_key >> SlotWidth) == '0;
    assign looked_key  = look_key;
  end

  // Queue flags, the only queue state that a flush clears
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
    end else if (flush) begin
      slot_used_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (push_fire && push_new[s] && !push_hit) slot_used_q[s] <= 1'b1;
        if (slot_freed && slot_looked[s]) slot_used_q[s] <= 1'b0;
      end
    end
  end

  // Queue contents. Each queue also keeps the entry behind its head, so that
  // a pop takes the new head and its state without reading the links first.
  // A free queue takes every push, and only its flag tells whether it holds
  // the push, which keeps the key comparison and the flush off these enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_head_q <= '0;
      slot_tail_q <= '0;
      slot_next_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (push_take && push_new[s]) begin
          slot_head_q[s] <= alloc_entry;
          slot_tail_q[s] <= alloc_entry;
        end

        if (pop_take && slot_looked[s]) begin
          if (single) slot_head_q[s] <= alloc_entry;
          else slot_head_q[s] <= next_head;
          if (!single && push_same && next_head == slot_tail_q[s]) begin
            slot_next_q[s] <= alloc_entry;
          end else if (!single) begin
            slot_next_q[s] <= entry_next_q[next_head];
          end
        end

        if (push_take && push_match[s]) begin
          slot_tail_q[s] <= alloc_entry;
          if (slot_single[s] && !(pop_take && slot_looked[s])) slot_next_q[s] <= alloc_entry;
        end
      end
    end
  end

  // Free entries. After a reset or a flush every entry is handed out once
  // from the counter, and a popped entry goes into the FIFO, usable from the
  // next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q      <= '0;
      fresh_left_q <= 1'b1;
      free_rd_q    <= '0;
      free_wr_q    <= '0;
      free_count_q <= '0;
    end else if (flush) begin
      fresh_q      <= '0;
      fresh_left_q <= 1'b1;
      free_rd_q    <= '0;
      free_wr_q    <= '0;
      free_count_q <= '0;
    end else begin
      if (push_fire && fresh_left_q) begin
        fresh_q      <= entry_step(fresh_q);
        fresh_left_q <= fresh_q != entry_t'(Depth - 1);
      end
      if (push_fire && !fresh_left_q) free_rd_q <= entry_step(free_rd_q);
      if (pop_fire) free_wr_q <= entry_step(free_wr_q);
      free_count_q <= free_count_q + free_count_t'(pop_fire) -
          free_count_t'(push_fire && !fresh_left_q);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_take) free_q[free_wr_q] <= head;
  end

  // Entry contents. The pool keeps the state each burst was pushed with, less
  // the bits that PoolSource rebuilds, and is read only when the burst becomes
  // a head.
  always_ff @(posedge clk) begin
    if (push_take && push_hit) entry_next_q[push_tail] <= alloc_entry;
  end

  if (PoolEmpty) begin : g_no_pool
    assign entry_info_q = '0;
  end else begin : g_pool
    always_ff @(posedge clk) begin
      if (push_take) entry_info_q[alloc_entry] <= to_pool(push_info);
    end
  end

  // Head state. The looked-up queue takes one value, chosen late by the pop,
  // and a free queue takes every push.
  if (HasInfo) begin : g_heads
    logic [InfoWidth-1:0] head_next;
    logic                 head_write;

    always_comb begin
      head_next = update_info;
      if (pop_pick && !single) head_next = from_pool(entry_info_q[next_head]);
      else if (pop_pick) head_next = push_info;
    end

    // A queue that the pop empties takes a value too, which is never read
    assign head_write = look_hit && (update || pop);

    always_ff @(posedge clk) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (head_write && slot_looked[s]) slot_info_q[s] <= head_next;
        else if (push_take && push_new[s]) slot_info_q[s] <= push_info;
      end
    end
  end else begin : g_no_heads
    logic unused_info;
    assign unused_info = ^{push_info, update_info, update, pop_pick, entry_info_q};
    assign slot_info_q = '0;
  end

`ifndef SYNTHESIS
  // Entries in use, kept for the checks alone
  logic        [Depth-1:0] check_used_q;
  int unsigned             check_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_used_q <= '0;
    end else if (flush) begin
      check_used_q <= '0;
    end else begin
      if (pop_fire) check_used_q[head] <= 1'b0;
      if (push_fire) check_used_q[alloc_entry] <= 1'b1;
    end
  end

  always_comb begin
    check_free = 0;
    for (int e = 0; e < Depth; e++) begin
      if (!check_used_q[e]) check_free++;
    end
  end

  // verilog_format: off
  head_entry_used : assert property (@(posedge clk) disable iff (!rst_n)
      look_hit |-> check_used_q[head]);

  push_never_full : assert property (@(posedge clk) disable iff (!rst_n)
      push_fire |-> !check_used_q[alloc_entry]);

  push_with_room : assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !flush |-> push_ready);

  // The free count never loses an entry, also across a flush
  room_while_free : assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ok == (check_free != 0));

  // A direct lookup with no beat in has an unknown key and hit. We check
  // only a known hit, because push_same is read only under a pop, which
  // comes with a beat.
  push_same_is_look : assert property (@(posedge clk) disable iff (!rst_n)
      push_fire && look_hit === 1'b1 |-> push_same == push_match[look_slot]);

  free_entries_counted : assert property (@(posedge clk) disable iff (!rst_n)
      check_free == int'(free_count_q) + (fresh_left_q ? Depth - int'(fresh_q) : 0));

  look_one_slot : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(key_match) && $onehot0(push_match) && $onehot0(push_new));

  // A bit the pool rebuilds must be pushed as the pool rebuilds it
  pool_rebuilds_push : assert property (@(posedge clk) disable iff (!rst_n)
      push_fire |-> from_pool(to_pool(push_info)) == push_info);
  // verilog_format: on

  if (LookStage) begin : g_look_checks
    // verilog_format: off
    look_follows_slots : assert property (@(posedge clk) disable iff (!rst_n)
        look_hit |-> slot_used_q[look_slot] &&
                     (!Cam || slot_key_q[look_slot] == g_look_stage.key_q));

    look_one_match : assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(g_look_stage.match_q) &&
        g_look_stage.hit_q == (g_look_stage.match_q != '0) &&
        (!g_look_stage.hit_q || g_look_stage.match_q[g_look_stage.slot_q]));
    // verilog_format: on
  end
`endif

endmodule

// Per-ID queues of burst state for the read converters
//
// Every accepted read burst is appended to the queue of its ID, kept as a
// linked list in a small pool of entries. The state of each queue's head burst
// is also held in a register of its own, so that a response beat reads and
// updates it through the queue select alone, and a pop loads the next burst's
// state from the pool. With Cam set, IDs of KeyWidth bits are mapped to
// NumSlots queues by comparison. Otherwise the low ID bits select the queue
// directly, and a higher ID has no queue. A flush empties every queue.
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
  input  logic [ KeyWidth-1:0]                look_key,
  output logic                                look_hit,
  output logic [SlotWidth-1:0]                look_slot,
  output logic [InfoWidth-1:0]                look_info,
  // head state of every queue
  output logic [ NumSlots-1:0][InfoWidth-1:0] head_info,
  // head update or pop of the looked-up queue
  input  logic                                update,
  input  logic                                pop,
  input  logic [InfoWidth-1:0]                update_info,
  // the lowest queue that holds a burst
  output logic                                first_valid,
  output logic [ KeyWidth-1:0]                first_key
);

  localparam logic [7:0] PoolKeep = 8'hff;
  localparam logic [7:0] PoolZero = 8'hfe;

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

  // Entry pool
  logic [     Depth-1:0]                 entry_used_q;
  logic [     Depth-1:0][ PoolWidth-1:0] entry_info_q;
  logic [     Depth-1:0][EntryWidth-1:0] entry_next_q;

  // Queues
  logic [  NumSlots-1:0]                 slot_used_q;
  logic [  NumSlots-1:0][  KeyWidth-1:0] slot_key_q;
  logic [  NumSlots-1:0][EntryWidth-1:0] slot_head_q;
  logic [  NumSlots-1:0][EntryWidth-1:0] slot_tail_q;
  logic [  NumSlots-1:0][ InfoWidth-1:0] slot_info_q;
  logic [  NumSlots-1:0][EntryWidth-1:0] slot_next_q;

  logic                                  alloc_ok;
  logic [EntryWidth-1:0]                 alloc_entry;
  logic                                  push_hit;
  logic [ SlotWidth-1:0]                 push_slot;
  logic                                  push_new_ok;
  logic [ SlotWidth-1:0]                 push_new_slot;
  logic [ SlotWidth-1:0]                 push_target;
  logic                                  push_fire;
  logic                                  pop_fire;
  logic                                  update_fire;
  logic [EntryWidth-1:0]                 head;
  logic                                  single;
  logic                                  push_same;
  logic [EntryWidth-1:0]                 next_head;
  logic                                  push_single;

  // Lowest free entry
  always_comb begin
    alloc_ok    = 1'b0;
    alloc_entry = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (!entry_used_q[e]) begin
        alloc_ok    = 1'b1;
        alloc_entry = EntryWidth'(e);
      end
    end
  end

  // Slot selection
  if (Cam) begin : g_cam
    always_comb begin
      look_hit      = 1'b0;
      look_slot     = '0;
      push_hit      = 1'b0;
      push_slot     = '0;
      push_new_ok   = 1'b0;
      push_new_slot = '0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (slot_used_q[s] && slot_key_q[s] == look_key) begin
          look_hit  = 1'b1;
          look_slot = SlotWidth'(s);
        end
        if (slot_used_q[s] && slot_key_q[s] == push_key) begin
          push_hit  = 1'b1;
          push_slot = SlotWidth'(s);
        end
        if (!slot_used_q[s]) begin
          push_new_ok   = 1'b1;
          push_new_slot = SlotWidth'(s);
        end
      end
    end
  end else begin : g_direct
    // An ID beyond the slots has nothing queued
    assign look_slot     = SlotWidth'(look_key);
    assign look_hit      = slot_used_q[look_slot] && (look_key >> SlotWidth) == '0;
    assign push_slot     = SlotWidth'(push_key);
    assign push_hit      = slot_used_q[push_slot];
    assign push_new_ok   = 1'b1;
    assign push_new_slot = push_slot;

    logic unused_keys;
    assign unused_keys = ^slot_key_q;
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

  assign push_target = push_hit ? push_slot : push_new_slot;
  assign push_ready  = alloc_ok && (push_hit || push_new_ok);
  assign push_fire   = push_valid && push_ready && !flush;
  assign pop_fire    = look_hit && pop && !flush;
  assign update_fire = look_hit && update && !pop && !flush;

  assign head        = slot_head_q[look_slot];
  assign next_head   = slot_next_q[look_slot];
  assign push_single = slot_head_q[push_target] == slot_tail_q[push_target];
  assign look_info   = slot_info_q[look_slot];
  assign head_info   = slot_info_q;
  assign single      = head == slot_tail_q[look_slot];
  assign push_same   = push_fire && push_hit && push_slot == look_slot;

  // Queue state. Each queue also keeps the entry behind its head, so that a
  // pop takes the new head and its state without reading the links first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_used_q <= '0;
      slot_used_q  <= '0;
      slot_key_q   <= '0;
      slot_head_q  <= '0;
      slot_tail_q  <= '0;
      slot_next_q  <= '0;
    end else if (flush) begin
      entry_used_q <= '0;
      slot_used_q  <= '0;
    end else begin
      if (pop_fire) begin
        entry_used_q[head] <= 1'b0;
        if (single && !push_same) slot_used_q[look_slot] <= 1'b0;
        else if (single) slot_head_q[look_slot] <= alloc_entry;
        else slot_head_q[look_slot] <= next_head;
        if (!single && push_same && next_head == slot_tail_q[look_slot]) begin
          slot_next_q[look_slot] <= alloc_entry;
        end else if (!single) begin
          slot_next_q[look_slot] <= entry_next_q[next_head];
        end
      end
      if (push_fire) begin
        entry_used_q[alloc_entry] <= 1'b1;
        slot_tail_q[push_target]  <= alloc_entry;
        if (push_hit && push_single && !(pop_fire && push_same)) begin
          slot_next_q[push_target] <= alloc_entry;
        end
        if (!push_hit) begin
          slot_used_q[push_target] <= 1'b1;
          slot_key_q[push_target]  <= push_key;
          slot_head_q[push_target] <= alloc_entry;
        end
      end
    end
  end

  // Entry contents. The pool keeps the state each burst was pushed with, less
  // the bits that PoolSource rebuilds, and is read only when the burst becomes
  // a head.
  always_ff @(posedge clk) begin
    if (push_fire && push_hit) entry_next_q[slot_tail_q[push_target]] <= alloc_entry;
  end

  if (PoolEmpty) begin : g_no_pool
    assign entry_info_q = '0;
  end else begin : g_pool
    always_ff @(posedge clk) begin
      if (push_fire) entry_info_q[alloc_entry] <= to_pool(push_info);
    end
  end

  // Head state
  if (HasInfo) begin : g_heads
    always_ff @(posedge clk) begin
      if (update_fire) slot_info_q[look_slot] <= update_info;
      if (pop_fire && !single) slot_info_q[look_slot] <= from_pool(entry_info_q[next_head]);
      else if (pop_fire && push_same) slot_info_q[look_slot] <= push_info;
      if (push_fire && !push_hit) slot_info_q[push_target] <= push_info;
    end
  end else begin : g_no_heads
    logic unused_info;
    assign unused_info = ^{push_info, update_info, update_fire, entry_info_q};
    assign slot_info_q = '0;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  head_entry_used : assert property (@(posedge clk) disable iff (!rst_n)
      look_hit |-> entry_used_q[head]);

  push_never_full : assert property (@(posedge clk) disable iff (!rst_n)
      push_fire |-> !entry_used_q[alloc_entry]);

  // A bit the pool rebuilds must be pushed as the pool rebuilds it
  pool_rebuilds_push : assert property (@(posedge clk) disable iff (!rst_n)
      push_fire |-> from_pool(to_pool(push_info)) == push_info);
  // verilog_format: on
`endif

endmodule

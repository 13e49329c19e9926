// Read reservation counts of the reorder buffer
//
// We count the free slots and free read tags, and for the open burst of each
// class the beats it has reserved and the tags it has not finished. The ready
// of the checked port compares these registers with constants, so the request
// fields only pick a bit. A checked grant enters the counts at the end of its
// own cycle. A fast grant enters them a cycle later from the registered grant,
// and in that cycle the checked port grants nothing.
module gx_rob_room
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned BeatsWidth = 10,
  localparam int unsigned NumClasses = 2,
  localparam int unsigned AccWidth = $clog2(Cfg.RobSlots + 1) + 3
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         run,
  // checked reservation
  input  logic                         rd_req_valid,
  output logic                         rd_req_ready,
  input  logic                         rd_req_crit,
  input  logic                         rd_req_first,
  input  logic                         rd_req_last,
  input  logic                         rd_req_decerr,
  input  logic        [BeatsWidth-1:0] rd_req_beats_m1,
  // room for a fast grant
  output logic                         rd_room,
  input  logic                         rd_grant_possible,
  // fast grant of the cycle before, and closing grants registered
  input  logic                         fast_pending,
  input  logic                         fast_last,
  input  logic        [BeatsWidth-1:0] fast_beats_m1,
  input  logic        [NumClasses-1:0] grant_close,
  // R channel read of this cycle
  input  logic                         issue_valid,
  input  logic                         issue_decerr,
  input  logic                         finish_valid,
  input  logic                         issue_open,
  input  logic                         issue_class,
  // registered counts
  output logic signed [  AccWidth-1:0] slots_free,
  output logic signed [  AccWidth-1:0] tags_free,
  output logic        [NumClasses-1:0] burst_open
);

  localparam int unsigned NumSlots = Cfg.RobSlots;
  localparam int unsigned NumTags = Cfg.ReadTags;
  localparam int unsigned SlotFloor = MaxPacketBeats;
  localparam int unsigned CritSlots = (NumSlots / 4 > SlotFloor) ? NumSlots / 4 : SlotFloor;
  localparam int unsigned CritTags = NumTags / 8;
  localparam int unsigned PacketBeatsWidth = $clog2(MaxPacketBeats);

  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [PacketBeatsWidth-1:0] index_t;

  // Room state, with every checked grant up to the last edge counted
  typedef struct packed {
    acc_t                  slots;
    acc_t                  tags;
    logic [NumClasses-1:0] open;
    acc_t [NumClasses-1:0] beats;
    acc_t [NumClasses-1:0] tags_open;
  } room_t;

  room_t                                           room_state_q;
  room_t                                           room_now;
  room_t                                           room_issued;
  room_t                                           room_checked;
  room_t                                           room_fast;
  room_t                                           room_next;
  logic                                            room_q;

  // Checks
  logic   [    NumClasses-1:0][  MaxPacketBeats:0] pool_at_least;
  logic   [    NumClasses-1:0][MaxPacketBeats-1:0] new_fits;
  logic   [    NumClasses-1:0][MaxPacketBeats-1:0] more_fits;
  logic   [    NumClasses-1:0][  MaxPacketBeats:0] beats_are;
  logic   [    NumClasses-1:0]                     tag_room;
  logic   [    NumClasses-1:0]                     tags_open_any;
  logic                                            req_class;
  index_t                                          req_index;
  acc_t                                            req_beats;
  logic                                            slot_ok;
  logic                                            tag_needed;
  logic                                            tag_ok;
  logic                                            checked_grant;

  // R channel returns, counted a cycle late
  logic                                            issue_drain_q;
  logic                                            issue_finish_q;
  logic                                            issue_open_q;
  logic                                            issue_class_q;
  logic                                            issue_live;
  logic                                            live_drain;
  logic                                            live_finish;
  logic                                            slot_return;
  logic                                            tag_return;

  // Counts after a grant, by packet size
  acc_t   [    NumClasses-1:0]                     floor_left_now;
  acc_t   [    NumClasses-1:0]                     floor_left;
  acc_t   [    NumClasses-1:0]                     merged_slots;
  logic   [    NumClasses-1:0]                     merged_return;
  acc_t   [    NumClasses-1:0][  MaxPacketBeats:0] merged_minus;
  acc_t   [    NumClasses-1:0][MaxPacketBeats-1:0] merged_less;
  acc_t   [  MaxPacketBeats:0]                     slots_minus;
  acc_t   [MaxPacketBeats-1:0]                     slots_less;
  acc_t                                            tags_less;

  // Fast grant taken from the registered grant
  index_t                                          fast_index;
  acc_t                                            fast_beats;
  acc_t                                            fast_cost;

  assign room_now   = room_state_q;
  assign slots_free = room_now.slots;
  assign tags_free  = room_now.tags;
  assign burst_open = room_now.open;

  // Checked request. Only DECERR entries, which reserve no slots, use the upper beat bits.
  assign req_class  = rd_req_crit;
  assign req_index  = rd_req_beats_m1[PacketBeatsWidth-1:0];
  assign req_beats  = acc_t'(req_index) + acc_t'(1);

  // Room checks from the registered counts through compares with constants.
  // pool_at_least[c][d] says that d slots are free above the class's reserve.
  // A later packet of i + 1 beats needs max(0, i + 1 - floor_left) slots of
  // that pool, where floor_left is 16 less the open burst's beats. So for
  // every count of open beats we know ahead which pool bit answers.
  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    localparam int unsigned SlotReserve = (c == 1) ? 0 : CritSlots;
    localparam int unsigned TagReserve = (c == 1) ? 0 : CritTags;

    for (genvar d = 0; d <= MaxPacketBeats; d++) begin : g_pool
      assign pool_at_least[c][d] = room_now.slots >= acc_t'(SlotReserve + d);
    end

    for (genvar a = 0; a <= MaxPacketBeats; a++) begin : g_beats
      if (a == MaxPacketBeats) begin : g_floor_used
        assign beats_are[c][a] = room_now.beats[c] >= acc_t'(a);
      end else begin : g_floor_left
        assign beats_are[c][a] = room_now.beats[c] == acc_t'(a);
      end
    end

    for (genvar i = 0; i < MaxPacketBeats; i++) begin : g_fits
      logic [MaxPacketBeats:0] fits_with;

      for (genvar a = 0; a <= MaxPacketBeats; a++) begin : g_with
        if (i + 1 + a <= MaxPacketBeats) begin : g_in_floor
          assign fits_with[a] = beats_are[c][a];
        end else begin : g_from_pool
          assign fits_with[a] = beats_are[c][a] && pool_at_least[c][i+1+a-MaxPacketBeats];
        end
      end

      assign new_fits[c][i]  = pool_at_least[c][i+1];
      assign more_fits[c][i] = |fits_with;
    end

    assign tag_room[c] = room_now.tags >= acc_t'(1 + TagReserve);
    assign tags_open_any[c] = room_now.tags_open[c] != '0;
  end

  always_comb begin
    if (rd_req_decerr) slot_ok = 1'b1;
    else if (rd_req_first && rd_req_last) slot_ok = new_fits[req_class][req_index];
    else if (rd_req_first) slot_ok = new_fits[req_class][MaxPacketBeats-1];
    else slot_ok = more_fits[req_class][req_index];
  end

  assign tag_needed = rd_req_decerr || rd_req_first || tags_open_any[req_class];
  assign tag_ok = !tag_needed || tag_room[req_class];

  // The counts have not yet taken a pending fast grant, so nothing is granted
  // against them in that cycle
  assign rd_req_ready = run && !fast_pending && slot_ok && tag_ok;
  assign checked_grant = rd_req_valid && rd_req_ready;

  // R channel returns enter the counts a cycle after the read, from registers.
  // A beat then counts as returned when it enters the output queue. A closing
  // grant in between counted the beat among its own, so it returns to F like
  // any other.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_drain_q  <= 1'b0;
      issue_finish_q <= 1'b0;
      issue_open_q   <= 1'b0;
      issue_class_q  <= 1'b0;
    end else begin
      issue_drain_q  <= issue_valid && !issue_decerr;
      issue_finish_q <= finish_valid;
      issue_open_q   <= issue_open;
      issue_class_q  <= issue_class;
    end
  end

  assign issue_live = issue_open_q && !grant_close[issue_class_q];
  assign live_drain = issue_drain_q && issue_live;
  assign live_finish = issue_finish_q && issue_live;

  // A beat returns to F unless it only grows its burst's floor surplus
  assign slot_return = (issue_drain_q && !issue_live) ||
      (live_drain && room_now.beats[issue_class_q] > acc_t'(SlotFloor));
  assign tag_return = (issue_finish_q && !issue_live) ||
      (live_finish && room_now.tags_open[issue_class_q] > acc_t'(1));

  always_comb begin
    room_issued.slots = room_now.slots + acc_t'(slot_return);
    room_issued.tags  = room_now.tags + acc_t'(tag_return);
    room_issued.open  = room_now.open;
    for (int c = 0; c < NumClasses; c++) begin
      room_issued.beats[c] = room_now.beats[c] - acc_t'(live_drain && issue_class_q == c[0]);
      room_issued.tags_open[c] = room_now.tags_open[c] -
          acc_t'(live_finish && issue_class_q == c[0]);
    end
  end

  // Counts after a grant for every packet size side by side, with the return
  // of this cycle picking one of two neighbours. A later packet of k beats
  // takes max(0, k - floor_left) slots, and a last one k - floor_left. F plus
  // the floor surplus of a class, the merged count, grows with every return to
  // F and with every drain of that class.
  for (genvar c = 0; c < NumClasses; c++) begin : g_floor
    logic drained;

    assign drained = live_drain && issue_class_q == c[0];
    assign floor_left_now[c] = (room_now.beats[c] < acc_t'(SlotFloor)) ?
        acc_t'(SlotFloor) - room_now.beats[c] : '0;
    assign floor_left[c] = !drained ? floor_left_now[c] :
        (room_now.beats[c] <= acc_t'(SlotFloor)) ? acc_t'(SlotFloor + 1) - room_now.beats[c] : '0;
    assign merged_slots[c] = room_now.slots + floor_left_now[c];
    assign merged_return[c] = slot_return || drained;

    for (genvar j = 0; j <= MaxPacketBeats; j++) begin : g_merged
      assign merged_minus[c][j] = merged_slots[c] - acc_t'(j);
    end

    for (genvar i = 0; i < MaxPacketBeats; i++) begin : g_less
      assign merged_less[c][i] = merged_return[c] ? merged_minus[c][i] : merged_minus[c][i+1];
    end
  end

  for (genvar j = 0; j <= MaxPacketBeats; j++) begin : g_minus
    assign slots_minus[j] = room_now.slots - acc_t'(j);
  end

  for (genvar i = 0; i < MaxPacketBeats; i++) begin : g_single
    assign slots_less[i] = slot_return ? slots_minus[i] : slots_minus[i+1];
  end

  assign tags_less = tag_return ? room_now.tags : room_now.tags - acc_t'(1);

  always_comb begin
    room_checked = room_issued;
    room_checked.tags = tags_less;
    if (rd_req_decerr) begin
      room_checked.slots = room_issued.slots;
    end else if (rd_req_first && rd_req_last) begin
      room_checked.slots = slots_less[req_index];
    end else if (rd_req_first) begin
      room_checked.slots = slots_less[MaxPacketBeats-1];
      room_checked.open[req_class] = 1'b1;
      room_checked.beats[req_class] = req_beats;
      room_checked.tags_open[req_class] = acc_t'(1);
    end else begin
      if (room_issued.tags_open[req_class] == '0) room_checked.tags = room_issued.tags;
      if (rd_req_last) begin
        room_checked.slots = merged_less[req_class][req_index];
        room_checked.open[req_class] = 1'b0;
        room_checked.beats[req_class] = '0;
        room_checked.tags_open[req_class] = '0;
      end else begin
        room_checked.slots = (req_beats <= floor_left[req_class]) ? room_issued.slots :
            merged_less[req_class][req_index];
        room_checked.beats[req_class] = room_issued.beats[req_class] + req_beats;
        room_checked.tags_open[req_class] = room_issued.tags_open[req_class] + acc_t'(1);
      end
    end
  end

  // A fast grant is a bulk first packet, taken from the registered grant
  assign fast_index = fast_last ? fast_beats_m1[PacketBeatsWidth-1:0] : index_t'(MaxPacketBeats - 1);
  assign fast_beats = acc_t'(fast_beats_m1[PacketBeatsWidth-1:0]) + acc_t'(1);

  always_comb begin
    room_fast = room_issued;
    room_fast.tags = tags_less;
    room_fast.slots = slots_less[fast_index];
    if (!fast_last) begin
      room_fast.open[0] = 1'b1;
      room_fast.beats[0] = fast_beats;
      room_fast.tags_open[0] = acc_t'(1);
    end
  end

  always_comb begin
    if (checked_grant) room_next = room_checked;
    else if (fast_pending) room_next = room_fast;
    else room_next = room_issued;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_state_q <= '{
          slots: acc_t'(NumSlots),
          tags: acc_t'(NumTags),
          open: '0,
          beats: '0,
          tags_open: '0
      };
    end else begin
      room_state_q <= room_next;
    end
  end

  // Room for a bulk first packet of 16 beats and its tag in the next cycle.
  // The pending fast grant is taken at its own cost, and a grant in this
  // cycle, which the room cannot see, is taken to cost 16 slots and one tag
  // whenever one is possible.
  assign fast_cost = !fast_pending ? '0 : fast_last ? fast_beats : acc_t'(SlotFloor);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else begin
      room_q <= run && (rd_grant_possible ?
          room_now.slots >= acc_t'(2 * SlotFloor + CritSlots) + fast_cost &&
          room_now.tags >= acc_t'(2 + CritTags) + acc_t'(fast_pending) :
          room_now.slots >= acc_t'(SlotFloor + CritSlots) + fast_cost &&
          room_now.tags >= acc_t'(1 + CritTags) + acc_t'(fast_pending));
    end
  end

  assign rd_room = room_q;

`ifndef SYNTHESIS
  no_checked_grant_beside_fast :
  assert property (@(posedge clk) disable iff (!rst_n) fast_pending |-> !checked_grant);

  fast_grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      fast_pending |-> fast_beats_m1 < BeatsWidth'(MaxPacketBeats));

  // A fast grant leaves the critical shares free
  fast_grant_keeps_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      fast_pending |-> room_fast.slots >= acc_t'(CritSlots) && room_fast.tags >= acc_t'(CritTags));

  slots_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_next.slots >= 0 && room_next.slots <= acc_t'(NumSlots));

  tags_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_next.tags >= 0 && room_next.tags <= acc_t'(NumTags));

  closing_grant_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_grant && !rd_req_decerr && !rd_req_first && rd_req_last |->
      !room_next.open[req_class]);

  open_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_next.beats[0] >= 0 && room_next.beats[1] >= 0 && room_next.tags_open[0] >= 0 &&
      room_next.tags_open[1] >= 0);
`endif

endmodule

// Read reservation counts of the reorder buffer
//
// We count the free slots and free read tags, and for the open burst of each
// class the beats it has reserved and the tags it has not finished. Every
// grant, checked or fast, is registered first, and the registered counts take
// it a cycle later. The checks of that next cycle add the registered grant to
// the registered counts, so the room they see is the same as if the grant had
// been counted at once, and nothing that arrives late in a cycle reaches the
// counts.
module gx_rob_room
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned BeatsWidth = 10,
  localparam int unsigned NumClasses = 2,
  localparam int unsigned PacketBeatsWidth = $clog2(MaxPacketBeats),
  localparam int unsigned AccWidth = $clog2(Cfg.RobSlots + 1) + 3
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               run,
  // checked reservation
  output logic                               rd_req_ready,
  input  logic                               rd_req_crit,
  input  logic                               rd_req_first,
  input  logic                               rd_req_last,
  input  logic                               rd_req_decerr,
  input  logic        [PacketBeatsWidth-1:0] rd_req_index,
  // room for a fast grant
  output logic                               rd_room,
  input  logic                               rd_grant_possible,
  // grant of either port in this cycle, and closing grants registered
  input  logic                               take_valid,
  input  logic                               take_crit,
  input  logic                               take_first,
  input  logic                               take_last,
  input  logic                               take_decerr,
  input  logic        [      BeatsWidth-1:0] take_beats_m1,
  input  logic        [      NumClasses-1:0] grant_close,
  // R channel read of this cycle
  input  logic                               issue_valid,
  input  logic                               issue_decerr,
  input  logic                               finish_valid,
  input  logic                               issue_open,
  input  logic                               issue_class,
  // counts with every grant up to the last edge
  output logic signed [        AccWidth-1:0] slots_free,
  output logic signed [        AccWidth-1:0] tags_free,
  output logic        [      NumClasses-1:0] burst_open
);

  localparam int unsigned NumSlots = Cfg.RobSlots;
  localparam int unsigned NumTags = Cfg.ReadTags;
  localparam int unsigned SlotFloor = MaxPacketBeats;
  localparam int unsigned CritSlots = (NumSlots / 4 > SlotFloor) ? NumSlots / 4 : SlotFloor;
  localparam int unsigned CritTags = NumTags / 8;
  localparam int unsigned CostRange = 2 * MaxPacketBeats;
  localparam int unsigned CostWidth = $clog2(CostRange + 1);

  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [PacketBeatsWidth-1:0] index_t;

  typedef struct packed {
    acc_t                  slots;
    acc_t                  tags;
    logic [NumClasses-1:0] open;
    acc_t [NumClasses-1:0] beats;
    acc_t [NumClasses-1:0] tags_open;
  } room_t;

  // Counts without the registered grant, and with it
  room_t                                         room_state_q;
  room_t                                         room_now;
  room_t                                         room_next;
  logic                                          room_q;

  // Registered grant and what its open burst's floor holds beyond its beats
  acc_t                                          grant_floor_q;
  acc_t   [  NumClasses-1:0]                     floor_left_next;
  logic                                          grant_class;
  acc_t                                          grant_beats;
  acc_t                                          floor_left;
  acc_t                                          grant_cost;
  logic                                          grant_valid;
  logic                                          grant_crit;
  logic                                          grant_first;
  logic                                          grant_last;
  logic                                          grant_decerr;
  logic   [  BeatsWidth-1:0]                     grant_beats_m1;
  logic   [   CostWidth-1:0]                     later_shift_next;
  logic   [  NumClasses-1:0][MaxPacketBeats-1:0] later_costs;
  logic   [             2:0]                     kind_taken;
  logic   [  NumClasses-1:0][               2:0] kind_q;
  logic   [  NumClasses-1:0][     CostRange:0]   later_shift_is_q;
  logic   [  NumClasses-1:0]                     grant_open_q;
  logic                                          grant_takes_tag;
  logic                                          takes_tag_next;
  logic   [MaxPacketBeats:0]                     grant_beats_is;
  logic   [  NumClasses-1:0][MaxPacketBeats-1:0] pool_beats_is_q;
  logic   [  NumClasses-1:0][MaxPacketBeats-1:0] grow_beats_is_q;

  // Checks
  logic   [  NumClasses-1:0][  MaxPacketBeats:0] pool_at_least;
  logic   [  NumClasses-1:0][MaxPacketBeats-1:0] new_fits;
  logic   [  NumClasses-1:0][MaxPacketBeats-1:0] more_fits;
  logic   [  NumClasses-1:0][  MaxPacketBeats:0] beats_are;
  logic   [  NumClasses-1:0]                     tag_room;
  logic   [  NumClasses-1:0]                     tags_open_any;
  logic                                          req_class;
  index_t                                        req_index;
  logic                                          slot_ok;
  logic                                          tag_needed;
  logic                                          tag_ok;

  // R channel returns, counted a cycle late
  logic                                          issue_drain_q;
  logic                                          issue_finish_q;
  logic                                          issue_open_q;
  logic                                          issue_class_q;
  logic                                          issue_live;
  logic                                          live_drain;
  logic                                          live_finish;
  logic                                          slot_return;
  logic                                          tag_return;
  logic   [  NumClasses-1:0]                     beats_over_floor;

  // The grant is registered here beside the copy that the tag tables take,
  // which fans out to every tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid    <= 1'b0;
      grant_crit     <= 1'b0;
      grant_first    <= 1'b0;
      grant_last     <= 1'b0;
      grant_decerr   <= 1'b0;
      grant_beats_m1 <= '0;
    end else begin
      grant_valid    <= take_valid;
      grant_crit     <= take_crit;
      grant_first    <= take_first;
      grant_last     <= take_last;
      grant_decerr   <= take_decerr;
      grant_beats_m1 <= take_beats_m1;
    end
  end

  assign grant_class = grant_crit;
  assign grant_beats = acc_t'(grant_beats_m1[PacketBeatsWidth-1:0]) + acc_t'(1);
  assign floor_left  = grant_floor_q;

  // Registered grant added to the registered counts. A later packet of b
  // beats takes max(0, b - floor_left) slots and a last one b - floor_left,
  // where floor_left is 16 less the open burst's beats, so a closing packet
  // can give back more than it takes.
  always_comb begin
    if (!grant_valid || grant_decerr) grant_cost = '0;
    else if (grant_first && grant_last) grant_cost = grant_beats;
    else if (grant_first) grant_cost = acc_t'(SlotFloor);
    else if (grant_last || grant_beats > floor_left) grant_cost = grant_beats - floor_left;
    else grant_cost = '0;
  end

  always_comb begin
    room_now       = room_state_q;
    room_now.slots = room_state_q.slots - grant_cost;
    room_now.tags  = room_state_q.tags - acc_t'(grant_takes_tag);
    if (grant_valid) begin
      if (grant_first && !grant_last && !grant_decerr) begin
        room_now.open[grant_class]      = 1'b1;
        room_now.beats[grant_class]     = grant_beats;
        room_now.tags_open[grant_class] = acc_t'(1);
      end else if (!grant_first && !grant_decerr) begin
        if (grant_last) begin
          room_now.open[grant_class]      = 1'b0;
          room_now.beats[grant_class]     = '0;
          room_now.tags_open[grant_class] = '0;
        end else begin
          room_now.beats[grant_class]     = room_state_q.beats[grant_class] + grant_beats;
          room_now.tags_open[grant_class] = room_state_q.tags_open[grant_class] + acc_t'(1);
        end
      end
    end
  end

  assign slots_free = room_now.slots;
  assign tags_free  = room_now.tags;
  assign burst_open = room_now.open;

  // Checked request
  assign req_class  = rd_req_crit;
  assign req_index  = rd_req_index;

  // Room checks compare the registered counts with constants and then shift
  // the answers by what the registered grant takes, so no adder is on the way
  // to the ready, and the request fields only pick a bit. slots_at_least[c][k]
  // says that k - 16 slots are free above the class's reserve before the
  // grant, and pool_at_least[c][d] that d are free after it. A later packet of
  // i + 1 beats needs max(0, i + 1 - floor_left) slots of that pool, so for
  // every count of open beats we know ahead which pool bit answers.
  //
  // The shift is the cost plus 16. We register which kind of cost the grant
  // has, one-hot as none, a first packet or a later packet that takes slots,
  // and for a later packet the shift itself, b - floor_left + 16. Both are
  // worked out in the grant's own cycle from the request fields and the next
  // floor, and the late grant only picks them, so the checks start from
  // registers. Only the checked port grants later packets, which keeps the
  // fast fields out of that adder, and a first packet leaves the choice
  // between a lone one and the first of several to grant_last, so the fast
  // port's last flag reaches only the registers it did before. Each class has
  // its own copy of these, and of the grant's beat count for each of its two
  // shifts, to keep their fanout off the ready. The later packet's shift and
  // the beat count are kept one-hot, which turns the three shifts into AND-OR
  // trees of registers instead of multiplexer trees behind heavily loaded
  // selects.
  localparam logic [2:0] KindNone = 3'b001;
  localparam logic [2:0] KindFirst = 3'b010;
  localparam logic [2:0] KindLater = 3'b100;

  assign later_shift_next = CostWidth'(req_index) +
      CostWidth'(acc_t'(SlotFloor + 1) - floor_left_next[req_class]);

  for (genvar c = 0; c < NumClasses; c++) begin : g_later_costs
    for (genvar i = 0; i < MaxPacketBeats; i++) begin : g_index
      assign later_costs[c][i] = acc_t'(i + 1) > floor_left_next[c];
    end
  end

  assign kind_taken[0] = !take_valid || take_decerr ||
      (!take_first && !take_last && !later_costs[req_class][req_index]);
  assign kind_taken[1] = take_valid && !take_decerr && take_first;
  assign kind_taken[2] = take_valid && !take_decerr && !take_first &&
      (take_last || later_costs[req_class][req_index]);

  // The tag count and the open burst checks take the same early answers
  assign takes_tag_next = take_valid &&
      (take_first || take_decerr || room_next.tags_open[take_crit] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q           <= {NumClasses{KindNone}};
      later_shift_is_q <= {NumClasses{(CostRange + 1)'(1) << MaxPacketBeats}};
      grant_open_q     <= '0;
      grant_takes_tag  <= 1'b0;
      pool_beats_is_q  <= {NumClasses{MaxPacketBeats'(1)}};
      grow_beats_is_q  <= {NumClasses{MaxPacketBeats'(1)}};
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        kind_q[c]           <= kind_taken;
        later_shift_is_q[c] <= (CostRange + 1)'(1) << later_shift_next;
        grant_open_q[c]     <= take_valid && !take_decerr && take_crit == c[0];
        pool_beats_is_q[c]  <= MaxPacketBeats'(1) << take_beats_m1[PacketBeatsWidth-1:0];
        grow_beats_is_q[c]  <= MaxPacketBeats'(1) << take_beats_m1[PacketBeatsWidth-1:0];
      end
      grant_takes_tag  <= takes_tag_next;
    end
  end

  // One-hot beats of the grant, decoded from the register without the adder
  assign grant_beats_is[0] = 1'b0;
  for (genvar a = 1; a <= MaxPacketBeats; a++) begin : g_grant_beats
    assign grant_beats_is[a] = grant_beats_m1[PacketBeatsWidth-1:0] == PacketBeatsWidth'(a - 1);
  end

  // Answers of every check at a count of free slots or open beats
  function automatic logic [CostRange+MaxPacketBeats:0] slots_at_least_of(acc_t slots,
                                                                          int unsigned reserve);
    logic [CostRange+MaxPacketBeats:0] at_least;
    for (int k = 0; k <= CostRange + MaxPacketBeats; k++) begin
      at_least[k] = slots >= acc_t'(reserve + k) - acc_t'(MaxPacketBeats);
    end
    return at_least;
  endfunction

  function automatic logic [2*MaxPacketBeats+1:0] beats_at_least_of(acc_t beats);
    logic [2*MaxPacketBeats+1:0] at_least;
    for (int k = 0; k <= 2 * MaxPacketBeats + 1; k++) begin
      at_least[k] = beats >= acc_t'(k) - acc_t'(MaxPacketBeats);
    end
    return at_least;
  endfunction

  // One-hot count of open beats, the last bit for 16 or more
  function automatic logic [MaxPacketBeats:0] beats_one_hot(logic [MaxPacketBeats:0] at_least);
    logic [MaxPacketBeats:0] one_hot;
    for (int a = 0; a < MaxPacketBeats; a++) one_hot[a] = at_least[a] && !at_least[a+1];
    one_hot[MaxPacketBeats] = at_least[MaxPacketBeats];
    return one_hot;
  endfunction

  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    localparam int unsigned SlotReserve = (c == 1) ? 0 : CritSlots;
    localparam int unsigned TagReserve = (c == 1) ? 0 : CritTags;

    logic [CostRange+MaxPacketBeats:0] slots_at_least_next;
    logic [CostRange+MaxPacketBeats:0] slots_at_least_q;
    logic [2*MaxPacketBeats+1:0] beats_at_least_next;
    logic [2*MaxPacketBeats+1:0] beats_at_least_q;
    logic [MaxPacketBeats:0] kept_q;
    logic [MaxPacketBeats:0] pool_single;
    logic [MaxPacketBeats:0] pool_later;
    logic [MaxPacketBeats:0] grown;
    logic grant_here;

    // The slot and beat comparisons of the next cycle run here on the next
    // counts and are registered, so the checks only shift registered answers
    // by registered amounts
    assign slots_at_least_next = slots_at_least_of(room_next.slots, SlotReserve);
    assign beats_at_least_next = beats_at_least_of(room_next.beats[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slots_at_least_q <= slots_at_least_of(acc_t'(NumSlots), SlotReserve);
        beats_at_least_q <= beats_at_least_of('0);
        kept_q           <= (MaxPacketBeats + 1)'(1);
      end else begin
        slots_at_least_q <= slots_at_least_next;
        beats_at_least_q <= beats_at_least_next;
        kept_q           <= beats_one_hot(beats_at_least_next[2*MaxPacketBeats:MaxPacketBeats]);
      end
    end

    // Pool after the grant, for each kind of cost
    always_comb begin
      pool_single = '0;
      for (int b = 0; b < MaxPacketBeats; b++) begin
        for (int k = 0; k <= MaxPacketBeats; k++) begin
          pool_single[k] |= pool_beats_is_q[c][b] && slots_at_least_q[MaxPacketBeats+1+k+b];
        end
      end
    end

    always_comb begin
      pool_later = '0;
      for (int d = 0; d <= CostRange; d++) begin
        for (int k = 0; k <= MaxPacketBeats; k++) begin
          pool_later[k] |= later_shift_is_q[c][d] && slots_at_least_q[k+d];
        end
      end
    end
    assign pool_at_least[c] =
        ({(MaxPacketBeats + 1){kind_q[c][0]}} & slots_at_least_q[MaxPacketBeats+:MaxPacketBeats+1]) |
        ({(MaxPacketBeats + 1){kind_q[c][1] && grant_last}} & pool_single) |
        ({(MaxPacketBeats + 1){kind_q[c][1] && !grant_last}} &
         slots_at_least_q[2*MaxPacketBeats+:MaxPacketBeats+1]) |
        ({(MaxPacketBeats + 1){kind_q[c][2]}} & pool_later);

    // Open beats after the grant, the kept count moved up by the grant's beats
    always_comb begin
      grown = '0;
      for (int b = 0; b < MaxPacketBeats; b++) begin
        for (int a = b + 1; a < MaxPacketBeats; a++) begin
          grown[a] |= grow_beats_is_q[c][b] && kept_q[a-b-1];
        end
        grown[MaxPacketBeats] |= grow_beats_is_q[c][b] && beats_at_least_q[2*MaxPacketBeats-1-b];
      end
    end
    assign grant_here = grant_open_q[c] && !(grant_first && grant_last);

    always_comb begin
      if (!grant_here) beats_are[c] = kept_q;
      else if (grant_first) beats_are[c] = grant_beats_is;
      else if (grant_last) beats_are[c] = (MaxPacketBeats + 1)'(1);
      else beats_are[c] = grown;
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

    // Open beats above the floor after the grant, for the R channel's returns.
    // A later packet's sum comes from the registered answers moved by its
    // one-hot beats, which keeps the beat adder and grant_crit's fanout off
    // the slot count.
    always_comb begin
      if (!grant_open_q[c] || (grant_first && grant_last)) begin
        beats_over_floor[c] = beats_at_least_q[2*MaxPacketBeats+1];
      end else if (grant_first || grant_last) begin
        beats_over_floor[c] = 1'b0;
      end else begin
        beats_over_floor[c] = 1'b0;
        for (int b = 0; b < MaxPacketBeats; b++) begin
          beats_over_floor[c] |= grow_beats_is_q[c][b] && beats_at_least_q[2*MaxPacketBeats-b];
        end
      end
    end

    assign tag_room[c] = grant_takes_tag ? room_state_q.tags >= acc_t'(2 + TagReserve) :
        room_state_q.tags >= acc_t'(1 + TagReserve);
    assign tags_open_any[c] = grant_here ? !grant_last : room_state_q.tags_open[c] != '0;
  end

  always_comb begin
    if (rd_req_decerr) slot_ok = 1'b1;
    else if (rd_req_first && rd_req_last) slot_ok = new_fits[req_class][req_index];
    else if (rd_req_first) slot_ok = new_fits[req_class][MaxPacketBeats-1];
    else slot_ok = more_fits[req_class][req_index];
  end

  assign tag_needed   = rd_req_decerr || rd_req_first || tags_open_any[req_class];
  assign tag_ok       = !tag_needed || tag_room[req_class];

  assign rd_req_ready = run && slot_ok && tag_ok;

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
  assign slot_return = (issue_drain_q && !issue_live) || (live_drain && beats_over_floor[issue_class_q]);
  assign tag_return = (issue_finish_q && !issue_live) ||
      (live_finish && room_now.tags_open[issue_class_q] > acc_t'(1));

  always_comb begin
    room_next.slots = room_now.slots + acc_t'(slot_return);
    room_next.tags  = room_now.tags + acc_t'(tag_return);
    room_next.open  = room_now.open;
    for (int c = 0; c < NumClasses; c++) begin
      room_next.beats[c] = room_now.beats[c] - acc_t'(live_drain && issue_class_q == c[0]);
      room_next.tags_open[c] = room_now.tags_open[c] - acc_t'(live_finish && issue_class_q == c[0]);
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_floor
    assign floor_left_next[c] = (room_next.beats[c] < acc_t'(SlotFloor)) ?
        acc_t'(SlotFloor) - room_next.beats[c] : '0;
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_floor_q <= acc_t'(SlotFloor);
    else grant_floor_q <= floor_left_next[take_crit];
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
  // A grant in this cycle, which the room cannot see, is taken to cost 16
  // slots and one tag whenever one is possible.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else begin
      room_q <= run && (rd_grant_possible ?
          room_now.slots >= acc_t'(2 * SlotFloor + CritSlots) &&
          room_now.tags >= acc_t'(2 + CritTags) :
          room_now.slots >= acc_t'(SlotFloor + CritSlots) && room_now.tags >= acc_t'(1 + CritTags));
    end
  end

  assign rd_room = room_q;

`ifndef SYNTHESIS
  grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_decerr |-> grant_beats_m1 < BeatsWidth'(MaxPacketBeats));

  slots_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_now.slots >= 0 && room_now.slots <= acc_t'(NumSlots) && room_next.slots >= 0 &&
      room_next.slots <= acc_t'(NumSlots));

  tags_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_now.tags >= 0 && room_now.tags <= acc_t'(NumTags) && room_next.tags >= 0 &&
      room_next.tags <= acc_t'(NumTags));

  closing_grant_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_decerr && !grant_first && grant_last |-> !room_now.open[grant_class]);

  // The pool that the registered kind picks is the one the cost shifts to
  function automatic logic [CostWidth-1:0] kind_shift(logic [2:0] kind, logic [CostWidth-1:0] later,
                                                      logic last,
                                                      logic [PacketBeatsWidth-1:0] beats_m1);
    case (kind)
      KindNone: return CostWidth'(MaxPacketBeats);
      KindFirst:
      return last ? CostWidth'(beats_m1) + CostWidth'(MaxPacketBeats + 1) :
          CostWidth'(2 * MaxPacketBeats);
      KindLater: return later;
      default: return '0;
    endcase
  endfunction

  function automatic logic [CostWidth-1:0] one_hot_index(logic [CostRange:0] one_hot);
    logic [CostWidth-1:0] index;
    index = '0;
    for (int d = 0; d <= CostRange; d++) begin
      if (one_hot[d]) index = CostWidth'(d);
    end
    return index;
  endfunction

  shift_follows_cost :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kind_q[0] != KindLater || $onehot(later_shift_is_q[0])) && kind_shift(
      kind_q[0], one_hot_index(later_shift_is_q[0]), grant_last, grant_beats_m1[PacketBeatsWidth-1:0]
  ) == CostWidth'(grant_cost + acc_t'(MaxPacketBeats)));

  // The shift holds the request's index, unknown after reset, and is read
  // only under the later-packet kind
  class_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_q[1] == kind_q[0] && (kind_q[0] != KindLater || later_shift_is_q[1] == later_shift_is_q[0]));

  beats_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |->
      pool_beats_is_q == {NumClasses{MaxPacketBeats'(1) << grant_beats_m1[PacketBeatsWidth-1:0]}} &&
      grow_beats_is_q == {NumClasses{MaxPacketBeats'(1) << grant_beats_m1[PacketBeatsWidth-1:0]}});

  // The one-hot shifts give what shifts by the binary count give
  for (genvar c = 0; c < NumClasses; c++) begin : g_shift_check
    shifts_follow_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid |-> g_check[c].pool_single == (MaxPacketBeats + 1)'(
        g_check[c].slots_at_least_q[CostRange+MaxPacketBeats:MaxPacketBeats+1] >>
        grant_beats_m1[PacketBeatsWidth-1:0]) &&
        g_check[c].grown == beats_one_hot((MaxPacketBeats + 1)'(
        g_check[c].beats_at_least_q >> ~grant_beats_m1[PacketBeatsWidth-1:0])));
  end

  open_grant_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_open_q == ({NumClasses{grant_valid && !grant_decerr}} &
      NumClasses'(grant_class ? 2'b10 : 2'b01)));

  tag_take_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_takes_tag == (grant_valid &&
      (grant_first || grant_decerr || room_state_q.tags_open[grant_class] != '0)));

  kind_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(kind_q[0]));

  later_from_checked_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && !take_first && !take_decerr |->
      take_beats_m1[PacketBeatsWidth-1:0] == req_index && take_crit == req_class);

  floor_left_follows_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_floor_q == ((room_state_q.beats[grant_class] < acc_t'(SlotFloor)) ?
      acc_t'(SlotFloor) - room_state_q.beats[grant_class] : '0));

  over_floor_follows_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      beats_over_floor == {room_now.beats[1] > acc_t'(SlotFloor), room_now.beats[0] > acc_t'(SlotFloor)});

  open_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_next.beats[0] >= 0 && room_next.beats[1] >= 0 && room_next.tags_open[0] >= 0 &&
      room_next.tags_open[1] >= 0);

  // Every first packet has the room that the checks of its class ask for,
  // also one from the fast port, which only saw rd_room
  first_grant_fits_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && !take_decerr && take_first |->
      (take_last ? new_fits[take_crit][take_beats_m1[PacketBeatsWidth-1:0]] :
                   new_fits[take_crit][MaxPacketBeats-1] && !room_now.open[take_crit]) &&
      tag_room[take_crit]);
`endif

endmodule

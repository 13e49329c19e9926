// Response side of the target interface
//
// R beats are registered and written into the response staging RAM, each
// read's beats at a run of slots that it takes at its first beat and that its
// AR has reserved room for. The read is found through the return-ID table's
// front tracker. B responses retire their tracker and merge the BRESP of split
// pieces. Finished responses queue per class and direction, and a two-stage
// head builder reads the request's attributes back and hands each response
// packet to its class stream, which reads its data from the staging RAM. A
// write dropped at a port reset gets a made-up SLVERR B of its own, slipped
// into the B register once its tracker is the oldest of its ID.
module gx_tgt_rsp
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned EntryWidth = (Cfg.RetIdShare > 1) ? $clog2(Cfg.RetIdShare) : 1,
  localparam int unsigned RespSlotWidth = $clog2(Cfg.RespStageSlots),
  localparam int unsigned RoomWidth = $clog2(Cfg.RespStageSlots + 1),
  localparam int unsigned WrTrackers = 16,
  localparam int unsigned WrSlots = WrTrackers + 4,
  localparam int unsigned WrSlotWidth = $clog2(WrSlots)
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  // AXI R and B at the flit width
  output logic                                                 resp_ready,
  input  logic                                                 r_valid,
  input  logic         [Cfg.AxiIdWidth-1:0]                    r_id,
  input  logic         [ Cfg.FlitWidth-1:0]                    r_data,
  input  logic         [               1:0]                    r_resp,
  input  logic                                                 r_last,
  input  logic                                                 r_made,
  input  logic                                                 b_valid,
  input  logic         [Cfg.AxiIdWidth-1:0]                    b_id,
  input  logic         [               1:0]                    b_resp,
  input  logic                                                 b_made,
  // reads presented at the port
  input  logic                                                 rd_alloc_valid,
  input  logic                                                 rd_alloc_crit,
  input  logic         [    EntryWidth-1:0]                    rd_alloc_entry,
  input  gx_head_t                                             rd_alloc_head,
  output logic         [               1:0][    RoomWidth-1:0] rd_room,
  // writes presented at the port
  input  logic                                                 wr_alloc_valid,
  input  logic                                                 wr_alloc_crit,
  input  logic         [    EntryWidth-1:0]                    wr_alloc_entry,
  input  gx_head_t                                             wr_alloc_head,
  output logic         [               1:0]                    wr_tracker_free,
  input  logic                                                 wr_alloc_drop,
  output logic         [               1:0]                    wr_drop_free,
  // read tables, [class] with 0 for bulk
  output logic         [               1:0]                    rd_append,
  output logic         [    EntryWidth-1:0]                    rd_append_entry,
  output logic         [ RespSlotWidth-1:0]                    rd_append_tracker,
  output logic         [    EntryWidth-1:0]                    rd_front_entry,
  input  logic         [               1:0]                    rd_front_valid,
  input  logic         [               1:0][RespSlotWidth-1:0] rd_front_tracker,
  output logic         [               1:0]                    rd_retire,
  // write tables
  output logic         [               1:0]                    wr_append,
  output logic         [    EntryWidth-1:0]                    wr_append_entry,
  output logic         [   WrSlotWidth-1:0]                    wr_append_tracker,
  output logic         [    EntryWidth-1:0]                    wr_front_entry,
  input  logic         [               1:0]                    wr_front_valid,
  input  logic         [               1:0][  WrSlotWidth-1:0] wr_front_tracker,
  output logic         [    EntryWidth-1:0]                    wr_peek_entry,
  input  logic         [               1:0]                    wr_peek_valid,
  input  logic         [               1:0][  WrSlotWidth-1:0] wr_peek_tracker,
  output logic         [               1:0]                    wr_retire,
  output logic         [               1:0]                    wr_retire_resp,
  output logic                                                 wr_retire_last,
  input  logic         [               1:0][              1:0] wr_merged_resp,
  // response streams, index 0 critical on VC 2 and index 1 bulk on VC 3
  input  logic         [TimestampWidth-1:0]                    timestamp,
  output logic         [               1:0]                    inj_valid,
  output gx_flit_ctl_t [               1:0]                    inj_ctl,
  output logic         [               1:0][ PayloadWidth-1:0] inj_payload,
  input  logic         [               1:0]                    inj_ready,
  // error events of built responses, and unknown-ID responses with bit 1 for B
  output gx_err_t                                              err,
  output logic         [               1:0]                    err_unknown
);

  localparam int unsigned Entries = Cfg.RetIdShare;
  localparam int unsigned RespSlots = Cfg.RespStageSlots;
  localparam int unsigned CritSlots = MaxPacketBeats;
  localparam int unsigned BulkSlots = RespSlots - CritSlots;
  localparam int unsigned WrSlotNumbers = 1 << WrSlotWidth;
  localparam int unsigned WordWidth = Cfg.FlitWidth + 2;
  localparam int unsigned BeatsWidth = $clog2(MaxPacketBeats + 1);
  localparam int unsigned CritSlotWidth = $clog2(CritSlots);
  localparam int unsigned Bulk = 0;
  localparam int unsigned Crit = 1;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam logic [1:0] RespSlverr = 2'b10;

  if (BulkSlots < MaxPacketBeats) begin : g_slots_check
    $error(
      "RespStageSlots %0d leaves no bulk share beside %0d critical slots", RespSlots, CritSlots
    );
  end

  typedef logic [RespSlotWidth-1:0] slot_t;
  typedef logic [WrSlotWidth-1:0] wr_slot_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [BeatsWidth-1:0] beats_t;

  // Request attributes kept for the response
  typedef struct packed {
    logic [AddrWidth-1:0]    addr;
    logic [3:0]              beats_m1;
    logic                    split_first;
    logic                    split_last;
    logic [TagWidth-1:0]     tag;
    logic [LocalIdWidth-1:0] local_id;
    gx_coord_t               src_x;
    gx_coord_t               src_y;
  } info_t;

  localparam int unsigned InfoWidth = $bits(info_t);

  // Finished responses
  typedef struct packed {
    slot_t      tracker;
    logic [1:0] resp;
    logic [1:0] log_resp;
    logic       exokay;
  } rd_done_t;

  typedef struct packed {
    wr_slot_t   tracker;
    logic [1:0] piece_resp;
    logic [1:0] merged_resp;
    logic       exokay;
    logic       last;
  } wr_done_t;

  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic info_t info_of(gx_head_t head);
    info_t info;
    info.addr        = head.addr;
    info.beats_m1    = head.beats_m1;
    info.split_first = head.split_first;
    info.split_last  = head.split_last;
    info.tag         = head.tag;
    info.local_id    = head.local_id;
    info.src_x       = head.src_x;
    info.src_y       = head.src_y;
    return info;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Ready once out of reset
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  assign resp_ready = run_q;

  // Registered R and B
  logic                      r_valid_q;
  logic [Cfg.AxiIdWidth-1:0] r_id_q;
  logic [ Cfg.FlitWidth-1:0] r_data_q;
  logic [               1:0] r_resp_q;
  logic                      r_last_q;
  logic                      r_made_q;
  logic                      b_valid_q;
  logic [Cfg.AxiIdWidth-1:0] b_id_q;
  logic [               1:0] b_resp_q;
  logic                      b_made_q;
  logic                      b_drop_q;
  logic                      drop_b_go;
  logic [Cfg.AxiIdWidth-1:0] drop_b_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= '0;
      r_last_q  <= 1'b0;
      r_made_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= '0;
      b_made_q  <= 1'b0;
      b_drop_q  <= 1'b0;
    end else begin
      r_valid_q <= r_valid && resp_ready;
      b_valid_q <= (b_valid && resp_ready) || drop_b_go;
      b_drop_q  <= drop_b_go;
      if (r_valid && resp_ready) begin
        r_id_q   <= r_id;
        r_resp_q <= r_resp;
        r_last_q <= r_last;
        r_made_q <= r_made;
      end
      if (b_valid && resp_ready) begin
        b_id_q   <= b_id;
        b_resp_q <= b_resp;
        b_made_q <= b_made;
      end else if (drop_b_go) begin
        b_id_q   <= drop_b_id;
        b_resp_q <= RespSlverr;
        b_made_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && resp_ready) r_data_q <= r_data;
  end

  // Staging rings, critical at slots 0 to 15 and bulk above. A critical read
  // takes its run of slots at its AR, and the tracker is named after the run.
  // A bulk read only reserves its beats at its AR and takes its run at its
  // first R beat, because the subordinate may answer reads of different IDs in
  // any order and a ring frees its slots only in the order it handed them out.
  // The critical class keeps AR order, so that no critical read waits for
  // slots of a read that was presented after it.
  localparam int unsigned BulkLocalWidth = $clog2(BulkSlots);
  localparam int unsigned BulkCountWidth = $clog2(BulkSlots + 1);

  typedef logic [BulkLocalWidth-1:0] bulk_local_t;
  typedef logic [BulkCountWidth-1:0] bulk_count_t;

  beats_t                                alloc_beats;
  logic        [                    1:0] ring_release;
  slot_t       [                    1:0] ring_release_slot;
  logic        [      CritSlotWidth-1:0] crit_base;
  logic        [$clog2(CritSlots+1)-1:0] crit_room;
  logic                                  bulk_alloc;
  slot_t                                 bulk_name;
  logic                                  name_release;
  slot_t                                 name_release_slot;
  logic                                  place;
  beats_t                                place_beats;
  slot_t                                 place_slot_q;
  slot_t                                 place_end;
  logic                                  place_q;
  beats_t                                place_beats_q;
  bulk_local_t                           bulk_base;
  bulk_count_t                           bulk_ring_room;
  bulk_count_t                           reserved_q;
  bulk_count_t                           bulk_room_q;

  assign alloc_beats = beats_t'(rd_alloc_head.beats_m1) + 1'b1;
  assign bulk_alloc  = rd_alloc_valid && !rd_alloc_crit;

  gx_tgt_ring #(
    .Slots(CritSlots)
  ) u_crit_ring (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc        (rd_alloc_valid && rd_alloc_crit),
    .alloc_beats  (alloc_beats),
    .alloc_base   (crit_base),
    .release_valid(ring_release[Crit]),
    .release_slot (CritSlotWidth'(ring_release_slot[Crit])),
    .room         (crit_room)
  );

  assign rd_room[Crit] = RoomWidth'(crit_room);

  // Bulk slots, taken a cycle after the first beat from the registered run,
  // in the same cycle as the reservation is released
  gx_tgt_ring #(
    .Slots(BulkSlots)
  ) u_bulk_ring (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc        (place_q),
    .alloc_beats  (place_beats_q),
    .alloc_base   (bulk_base),
    .release_valid(ring_release[Bulk]),
    .release_slot (BulkLocalWidth'(ring_release_slot[Bulk] - slot_t'(CritSlots))),
    .room         (bulk_ring_room)
  );

  assign place_end = slot_t'(32'(place_slot_q) + 32'(place_beats) >= RespSlots ?
                             32'(place_slot_q) + 32'(place_beats) - BulkSlots :
                             32'(place_slot_q) + 32'(place_beats));

  // The room leaves out the reserved beats and the AR taken up in this cycle.
  // It sees a freed slot a cycle late, which keeps it from ever being high early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q       <= 1'b0;
      place_beats_q <= '0;
      place_slot_q  <= slot_t'(CritSlots);
      reserved_q    <= '0;
      bulk_room_q   <= bulk_count_t'(BulkSlots);
    end else begin
      place_q <= place;
      if (place) begin
        place_beats_q <= place_beats;
        place_slot_q  <= place_end;
      end
      reserved_q <= reserved_q + (bulk_alloc ? bulk_count_t'(alloc_beats) : '0) -
          (place_q ? bulk_count_t'(place_beats_q) : '0);
      bulk_room_q <= bulk_ring_room - reserved_q - (bulk_alloc ? bulk_count_t'(alloc_beats) : '0);
    end
  end

  assign rd_room[Bulk] = RoomWidth'(bulk_room_q);

  // Bulk tracker names, the never-used ones first after reset and then the
  // freed ones in the order they were freed. A name in use always belongs to
  // a read that still holds a beat, so a read the room admits finds a name.
  bulk_local_t fresh_q;
  bulk_local_t bulk_local;
  logic        fresh_left_q;
  logic        freed_valid;
  bulk_local_t freed_front;
  logic        freed_full;
  bulk_count_t freed_count;

  gx_fifo #(
    .Depth(BulkSlots),
    .Width(BulkLocalWidth)
  ) u_names (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (name_release),
    .push_data(BulkLocalWidth'(name_release_slot - slot_t'(CritSlots))),
    .pop      (bulk_alloc && !fresh_left_q),
    .valid    (freed_valid),
    .front    (freed_front),
    .full     (freed_full),
    .count    (freed_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q      <= '0;
      fresh_left_q <= 1'b1;
    end else if (bulk_alloc && fresh_left_q) begin
      fresh_q <= fresh_q + 1'b1;
      if (fresh_q == bulk_local_t'(BulkSlots - 1)) fresh_left_q <= 1'b0;
    end
  end

  assign bulk_local = fresh_left_q ? fresh_q : freed_front;
  assign bulk_name  = slot_t'(bulk_local) + slot_t'(CritSlots);

  logic unused_bulk_ring;
  assign unused_bulk_ring = ^{bulk_base, freed_count};

  // Read trackers
  slot_t                      rd_tracker_new;
  logic  [RespSlots-1:0][3:0] rd_beats_m1_q;

  assign rd_tracker_new = rd_alloc_crit ? slot_t'(crit_base) : bulk_name;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beats_m1_q <= '0;
    end else if (rd_alloc_valid) begin
      rd_beats_m1_q[rd_tracker_new] <= rd_alloc_head.beats_m1;
    end
  end

  assign rd_append         = {rd_alloc_valid && rd_alloc_crit, rd_alloc_valid && !rd_alloc_crit};
  assign rd_append_entry   = rd_alloc_entry;
  assign rd_append_tracker = rd_tracker_new;

  // Write allocation, taken up a cycle after the AW decision, from a register.
  // The same class never decides in two cycles running, because its next AW
  // waits for the W burst of this one.
  logic   wr_new_valid_q;
  logic   wr_new_crit_q;
  logic   wr_new_drop_q;
  entry_t wr_new_entry_q;
  logic   wr_new_last_q;
  info_t  wr_new_info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_new_valid_q <= 1'b0;
      wr_new_crit_q  <= 1'b0;
      wr_new_drop_q  <= 1'b0;
      wr_new_entry_q <= '0;
      wr_new_last_q  <= 1'b0;
    end else begin
      wr_new_valid_q <= wr_alloc_valid;
      if (wr_alloc_valid) begin
        wr_new_crit_q  <= wr_alloc_crit;
        wr_new_drop_q  <= wr_alloc_drop;
        wr_new_entry_q <= wr_alloc_entry;
        wr_new_last_q  <= wr_alloc_head.split_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_alloc_valid) wr_new_info_q <= info_of(wr_alloc_head);
  end

  // Write slots, a pool per class. What is read by slot number spans all 32
  // numbers so that no read can pass its end, though only 20 are handed out.
  logic     [1:0][      WrSlots-1:0] wr_busy_q;
  logic     [1:0][WrSlotNumbers-1:0] wr_last_q;
  wr_slot_t [1:0]                    wr_free_index;
  logic     [1:0]                    wr_slot_free;
  logic     [1:0]                    wr_free_release;
  wr_slot_t                          wr_release_tracker;

  always_comb begin
    wr_free_index = '0;
    wr_slot_free  = '0;
    for (int cls = 0; cls < 2; cls++) begin
      for (int index = WrSlots - 1; index >= 0; index--) begin
        if (!wr_busy_q[cls][index]) begin
          wr_slot_free[cls]  = 1'b1;
          wr_free_index[cls] = wr_slot_t'(index);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q <= '0;
      wr_last_q <= '0;
    end else begin
      for (int cls = 0; cls < 2; cls++) begin
        if (wr_free_release[cls]) wr_busy_q[cls][wr_release_tracker] <= 1'b0;
      end
      if (wr_new_valid_q) begin
        wr_busy_q[wr_new_crit_q][wr_free_index[wr_new_crit_q]] <= 1'b1;
        wr_last_q[wr_new_crit_q][wr_free_index[wr_new_crit_q]] <= wr_new_last_q;
      end
    end
  end

  assign wr_append         = {wr_new_valid_q && wr_new_crit_q, wr_new_valid_q && !wr_new_crit_q};
  assign wr_append_entry   = wr_new_entry_q;
  assign wr_append_tracker = wr_free_index[wr_new_crit_q];

  // Dropped writes waiting for their made-up B, in drop order
  typedef struct packed {
    logic     crit;
    entry_t   entry;
    wr_slot_t tracker;
  } drop_t;

  localparam int unsigned DropDepth = 2 * WrSlots;

  logic                              drop_push;
  logic                              drop_valid;
  drop_t                             drop_front;
  logic                              drop_full;
  logic  [$clog2(DropDepth + 1)-1:0] drop_count;

  assign drop_push = wr_new_valid_q && wr_new_drop_q;

  gx_fifo #(
    .Depth(DropDepth),
    .Width($bits(drop_t))
  ) u_drops (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (drop_push),
    .push_data({wr_new_crit_q, wr_new_entry_q, wr_append_tracker}),
    .pop      (drop_b_go),
    .valid    (drop_valid),
    .front    (drop_front),
    .full     (drop_full),
    .count    (drop_count)
  );

  // The made-up B waits until the older writes of its ID are answered and no B
  // comes from the port in this cycle, so the B register is free for it
  assign wr_peek_entry = drop_front.entry;
  assign drop_b_go = drop_valid && !b_valid && wr_peek_valid[drop_front.crit] &&
      wr_peek_tracker[drop_front.crit] == drop_front.tracker;
  assign drop_b_id = drop_front.crit ? Cfg.AxiIdWidth'(Entries) + Cfg.AxiIdWidth'(drop_front.entry)
                                     : Cfg.AxiIdWidth'(drop_front.entry);

  // Attribute RAMs
  logic info_rd_req;
  slot_t info_rd_slot;
  info_t rd_info;
  logic info_wr_req;
  logic [WrSlotWidth:0] info_wr_index;
  info_t wr_info;

  gx_ram_1r1w #(
    .Depth(RespSlots),
    .Width(InfoWidth)
  ) u_rd_info (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (rd_alloc_valid),
    .wr_addr(rd_tracker_new),
    .wr_data(info_of(rd_alloc_head)),
    .rd_en  (info_rd_req),
    .rd_addr(info_rd_slot),
    .rd_data(rd_info)
  );

  gx_ram_1r1w #(
    .Depth(2 * WrSlotNumbers),
    .Width(InfoWidth)
  ) u_wr_info (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_new_valid_q),
    .wr_addr({wr_new_crit_q, wr_free_index[wr_new_crit_q]}),
    .wr_data(wr_new_info_q),
    .rd_en  (info_wr_req),
    .rd_addr(info_wr_index),
    .rd_data(wr_info)
  );

  // Response IDs
  logic   r_crit;
  entry_t r_entry;
  logic   r_known;
  logic   b_crit;
  entry_t b_entry;
  logic   b_known;

  assign r_crit = r_id_q >= Cfg.AxiIdWidth'(Entries);
  assign r_entry = entry_t'(r_crit ? r_id_q - Cfg.AxiIdWidth'(Entries) : r_id_q);
  assign r_known = r_id_q < Cfg.AxiIdWidth'(2 * Entries) && rd_front_valid[r_crit];
  assign b_crit = b_id_q >= Cfg.AxiIdWidth'(Entries);
  assign b_entry = entry_t'(b_crit ? b_id_q - Cfg.AxiIdWidth'(Entries) : b_id_q);
  assign b_known = b_id_q < Cfg.AxiIdWidth'(2 * Entries) && wr_front_valid[b_crit];

  assign rd_front_entry = r_entry;
  assign wr_front_entry = b_entry;

  // R beats into the staging RAM
  beats_t [1:0][Entries-1:0]      beat_q;
  logic   [1:0][Entries-1:0][1:0] r_acc_q;
  logic   [1:0][Entries-1:0][1:0] r_log_acc_q;
  logic   [1:0][Entries-1:0]      r_exokay_q;
  slot_t                          r_tracker;
  beats_t                         r_beat;
  logic   [1:0]                   r_resp_fixed;
  logic   [1:0]                   r_worst;
  logic   [1:0]                   r_log_worst;
  logic                           r_exokay;
  slot_t                          r_slot;
  logic                           r_write;
  logic                           r_done;

  assign r_tracker = rd_front_tracker[r_crit];
  assign r_beat = beat_q[r_crit][r_entry];
  assign r_resp_fixed = (r_resp_q == RespExokay) ? RespOkay : r_resp_q;
  assign r_worst = worst(r_acc_q[r_crit][r_entry], r_resp_fixed);
  assign r_log_worst = r_made_q ? r_log_acc_q[r_crit][r_entry] : worst(
    r_log_acc_q[r_crit][r_entry], r_resp_fixed
  );
  assign r_exokay = r_exokay_q[r_crit][r_entry] || r_resp_q == RespExokay;

  // Beat slot. The first beat of a bulk read takes its run where the bulk
  // ring stands, and that of a critical read starts the run named by its
  // tracker. Each later beat takes the slot after the one before.
  slot_t [1:0][Entries-1:0] next_slot_q;
  logic                     r_first;
  slot_t                    r_next;

  assign r_first = r_beat == '0;
  assign r_slot = !r_first ? next_slot_q[r_crit][r_entry] : r_crit ? r_tracker : place_slot_q;
  assign place = r_valid_q && r_known && r_first && !r_crit;
  assign place_beats = beats_t'(rd_beats_m1_q[r_tracker]) + 1'b1;
  assign r_next      = (r_slot == (r_crit ? slot_t'(CritSlots - 1) : slot_t'(RespSlots - 1))) ?
      (r_crit ? '0 : slot_t'(CritSlots)) : r_slot + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q <= '0;
    end else if (r_valid_q && r_known) begin
      next_slot_q[r_crit][r_entry] <= r_next;
    end
  end

  // Beats past the length of the AR are dropped so that no other packet's slot is hit
  assign r_write   = r_valid_q && r_known && r_beat <= beats_t'(rd_beats_m1_q[r_tracker]);
  assign r_done    = r_valid_q && r_known && r_last_q;
  assign rd_retire = {r_done && r_crit, r_done && !r_crit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      r_acc_q     <= '0;
      r_log_acc_q <= '0;
      r_exokay_q  <= '0;
    end else if (r_valid_q && r_known) begin
      if (r_last_q) begin
        beat_q[r_crit][r_entry]      <= '0;
        r_acc_q[r_crit][r_entry]     <= RespOkay;
        r_log_acc_q[r_crit][r_entry] <= RespOkay;
        r_exokay_q[r_crit][r_entry]  <= 1'b0;
      end else begin
        beat_q[r_crit][r_entry]      <= r_beat + 1'b1;
        r_acc_q[r_crit][r_entry]     <= r_worst;
        r_log_acc_q[r_crit][r_entry] <= r_log_worst;
        r_exokay_q[r_crit][r_entry]  <= r_exokay;
      end
    end
  end

  // B responses
  wr_slot_t       b_tracker;
  logic           b_last;
  logic     [1:0] b_resp_fixed;
  logic           b_done;

  assign b_tracker      = wr_front_tracker[b_crit];
  assign b_last         = wr_last_q[b_crit][b_tracker];
  assign b_resp_fixed   = (b_resp_q == RespExokay) ? RespOkay : b_resp_q;
  assign b_done         = b_valid_q && b_known;
  assign wr_retire      = {b_done && b_crit, b_done && !b_crit};
  assign wr_retire_resp = b_resp_fixed;
  assign wr_retire_last = b_last;

  // Writes outstanding at the subordinate, [class]
  typedef logic [$clog2(WrTrackers + 1)-1:0] wr_count_t;

  wr_count_t [1:0] wr_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_q <= '0;
    end else begin
      for (int cls = 0; cls < 2; cls++) begin
        wr_out_q[cls] <= wr_out_q[cls] + wr_count_t'(wr_append[cls] && !wr_new_drop_q) -
            wr_count_t'(wr_retire[cls] && !b_drop_q);
      end
    end
  end

  // The registered BRESP of this cycle frees its tracker for the AW decision of
  // the same cycle. Its piece holds the write slot for three cycles or more,
  // until the response head is built, which the four spare slots per class cover.
  // A class waits while its last decision is still being taken up, so that the
  // count and the pool it sees are whole.
  for (genvar cls = 0; cls < 2; cls++) begin : g_tracker_free
    assign wr_drop_free[cls] = wr_slot_free[cls] && !(wr_new_valid_q && wr_new_crit_q == cls[0]);
    assign wr_tracker_free[cls] = wr_drop_free[cls] &&
        (wr_out_q[cls] != wr_count_t'(WrTrackers) || (wr_retire[cls] && !b_drop_q));
  end

  // Finished responses
  rd_done_t       rd_done_new;
  wr_done_t       wr_done_new;
  logic     [1:0] rd_done_valid;

  // Made-up responses go back to the manager but are kept out of the error log
  assign rd_done_new = '{
      tracker: r_tracker,
      resp: r_worst,
      log_resp: r_log_worst,
      exokay: r_exokay
    };
  assign wr_done_new = '{
      tracker: b_tracker,
      piece_resp: b_made_q ? RespOkay : b_resp_fixed,
      merged_resp: wr_merged_resp[b_crit],
      exokay: b_resp_q == RespExokay,
      last: b_last
    };

  // Head builder and error events
  logic     [1:0] stream_free;
  logic     [1:0] stream_load;
  gx_head_t       head_new;
  beats_t         head_beats;
  slot_t          head_slot;
  logic           r_unknown;
  logic           b_unknown;

  // An unknown ID is logged once per burst, on its last beat
  assign r_unknown = r_valid_q && !r_known && r_last_q;

  // Finished reads waiting, seen only by the testbench's probes
  logic unused_done;
  assign unused_done = ^rd_done_valid;
  assign b_unknown   = b_valid_q && !b_known;

  // First staging slot of each read, read back beside its attributes
  slot_t data_slot;

  gx_ram_1r1w #(
    .Depth(RespSlots),
    .Width(RespSlotWidth)
  ) u_rd_base (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (r_valid_q && r_known && r_first),
    .wr_addr(r_tracker),
    .wr_data(r_slot),
    .rd_en  (info_rd_req),
    .rd_addr(info_rd_slot),
    .rd_data(data_slot)
  );

  assign name_release      = stream_load[Bulk] && head_new.msg == MsgReadResp;
  assign name_release_slot = head_slot;

  gx_tgt_build #(
    .Cfg(Cfg),
    .MyX(MyX),
    .MyY(MyY)
  ) u_build (
    .clk               (clk),
    .rst_n             (rst_n),
    .timestamp         (timestamp),
    .rd_retire         (rd_retire),
    .rd_done_new       (rd_done_new),
    .rd_done_valid     (rd_done_valid),
    .wr_retire         (wr_retire),
    .wr_done_new       (wr_done_new),
    .r_unknown         (r_unknown),
    .b_unknown         (b_unknown),
    .info_rd_req       (info_rd_req),
    .info_rd_slot      (info_rd_slot),
    .rd_info           (rd_info),
    .info_wr_req       (info_wr_req),
    .info_wr_index     (info_wr_index),
    .wr_info           (wr_info),
    .stream_free       (stream_free),
    .stream_load       (stream_load),
    .head_new          (head_new),
    .head_beats        (head_beats),
    .head_slot         (head_slot),
    .wr_free_release   (wr_free_release),
    .wr_release_tracker(wr_release_tracker),
    .err               (err),
    .err_unknown       (err_unknown)
  );

  // Staging RAM and the streams that read it. We register an R beat's write
  // once more, because its slot comes through the ID's table entry and beat
  // count. The stream reads a packet's slots only after its head is built,
  // at least three cycles after its last beat is written.
  logic                  ram_rd_en;
  slot_t                 ram_rd_addr;
  logic  [WordWidth-1:0] rd_word;
  logic                  r_write_q;
  slot_t                 r_slot_q;
  logic  [WordWidth-1:0] r_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_write_q <= 1'b0;
      r_slot_q  <= '0;
    end else begin
      r_write_q <= r_write;
      if (r_write) r_slot_q <= r_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (r_write) r_word_q <= {r_resp_fixed, r_data_q};
  end

  gx_ram_1r1w #(
    .Depth(RespSlots),
    .Width(WordWidth)
  ) u_stage (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (r_write_q),
    .wr_addr(r_slot_q),
    .wr_data(r_word_q),
    .rd_en  (ram_rd_en),
    .rd_addr(ram_rd_addr),
    .rd_data(rd_word)
  );

  gx_tgt_inject #(
    .Cfg(Cfg)
  ) u_inject (
    .clk              (clk),
    .rst_n            (rst_n),
    .stream_free      (stream_free),
    .stream_load      (stream_load),
    .head_new         (head_new),
    .head_beats       (head_beats),
    .head_slot        (data_slot),
    .timestamp        (timestamp),
    .ram_rd_en        (ram_rd_en),
    .ram_rd_addr      (ram_rd_addr),
    .rd_word          (rd_word),
    .ring_release     (ring_release),
    .ring_release_slot(ring_release_slot),
    .inj_valid        (inj_valid),
    .inj_ctl          (inj_ctl),
    .inj_payload      (inj_payload),
    .inj_ready        (inj_ready)
  );

`ifndef SYNTHESIS
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en && r_write_q |-> ram_rd_addr != r_slot_q);
  a_r_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q && r_known |-> r_last_q == (r_beat == beats_t'(rd_beats_m1_q[r_tracker])));
  a_wr_alloc_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc_valid |-> wr_tracker_free[wr_alloc_crit]);
  a_wr_alloc_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_new_valid_q |-> wr_slot_free[wr_new_crit_q] &&
      !wr_busy_q[wr_new_crit_q][wr_free_index[wr_new_crit_q]]);
  a_wr_alloc_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_new_valid_q && wr_alloc_valid |-> wr_alloc_crit != wr_new_crit_q);
  a_wr_out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wr_out_q[0]) <= WrTrackers && 32'(wr_out_q[1]) <= WrTrackers);
  a_wr_out_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !b_drop_q |->
      !(wr_retire[0] && wr_out_q[0] == '0) && !(wr_retire[1] && wr_out_q[1] == '0));
  // An AW at the tracker limit goes only beside a BRESP of its class
  a_wr_wake_on_bresp :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_alloc_valid && !wr_alloc_drop && 32'(wr_out_q[wr_alloc_crit]) == WrTrackers |->
      wr_retire[wr_alloc_crit] && !b_drop_q);
  a_drop_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_push |-> !drop_full);
  a_drop_b_retires :
  assert property (@(posedge clk) disable iff (!rst_n) b_drop_q |-> b_done && b_tracker == $past(
    drop_front.tracker
  ));
  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(drop_count) <= DropDepth);
  a_place_follows_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      !place_q |-> slot_t'(bulk_base) + slot_t'(CritSlots) == place_slot_q);
  a_reserved_fits :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= bulk_ring_room);
  a_name_left :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_alloc |-> fresh_left_q || freed_valid);
  a_names_fit :
  assert property (@(posedge clk) disable iff (!rst_n) name_release |-> !freed_full);
  a_wr_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      |wr_free_release |-> wr_busy_q[wr_free_release[Crit]][wr_release_tracker]);
`endif

endmodule

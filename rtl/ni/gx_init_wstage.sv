// W intake and write staging of the initiator
//
// W beats are taken for the front piece of the sequencer and written with
// their strobes into the staging RAM, a ring of flit slots. A piece whose last
// beat is in joins the staged queue of its class. Slots are freed as the
// injection side reads them, and the ring start moves over freed slots one per
// cycle, so a critical piece that leaves first frees its room a little later.
// Beats of an unmapped burst are taken and dropped. While the port side is in
// reset, the missing beats of every burst already accepted are filled with
// zero strobes so that its pieces still complete.
module gx_init_wstage
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumSlots = Cfg.InitWrStageSlots,
  localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned StrbWidth = Cfg.FlitWidth / 8
) (
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic                                        run,
  input  logic                                        fill,
  // AXI W
  input  logic                                        w_valid,
  output logic                                        w_ready,
  input  logic     [Cfg.FlitWidth-1:0]                w_data,
  input  logic     [    StrbWidth-1:0]                w_strb,
  input  logic                                        w_last,
  // pieces from the sequencer
  input  logic                                        piece_valid,
  output logic                                        piece_ready,
  input  gx_head_t                                    piece_head,
  input  logic                                        piece_drop,
  input  logic     [              9:0]                piece_drop_beats_m1,
  output logic                                        drop_done,
  // staged pieces, index 0 critical
  output logic     [              1:0]                staged_valid,
  output gx_head_t [              1:0]                staged_head,
  output logic     [              1:0][SlotWidth-1:0] staged_slot,
  input  logic     [              1:0]                staged_pop,
  // staging reads from the injection side
  input  logic                                        ram_rd_en,
  input  logic     [    SlotWidth-1:0]                ram_rd_addr,
  output logic     [ PayloadWidth-1:0]                ram_rd_data
);

  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam int unsigned StagedDepth = 4;
  localparam int unsigned BeatsWidth = 11;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [BeatsWidth-1:0] beats_t;

  typedef struct packed {
    gx_head_t head;
    slot_t    slot;
  } staged_t;

  localparam int unsigned StagedWidth = $bits(staged_t);

  if ((NumSlots & (NumSlots - 1)) != 0 || NumSlots < 2 * MaxPacketBeats) begin : g_slots_check
    $error(
      "InitWrStageSlots %0d must be a power of two of at least %0d", NumSlots, 2 * MaxPacketBeats
    );
  end

  ptr_t                                              wr_ptr_q;
  ptr_t                                              rd_ptr_q;
  ptr_t                                              used;
  logic    [NumSlots-1:0]                            freed_q;
  beats_t                                            count_q;
  slot_t                                             start_q;
  beats_t                                            total_m1;
  logic                                              last_beat;
  logic                                              piece_class;
  logic    [         1:0]                            staged_full;
  logic                                              intake_ready;
  logic                                              take;
  logic                                              store;
  logic                                              drop_done_q;
  staged_t                                           staged_entry;
  staged_t [         1:0]                            staged_front;
  logic    [         1:0][$clog2(StagedDepth+1)-1:0] staged_count;

  // Beat intake
  assign total_m1 = piece_drop ? beats_t'(piece_drop_beats_m1) : beats_t'(piece_head.beats_m1);
  assign last_beat = count_q == total_m1;
  assign piece_class = !piece_head.crit;
  assign used = wr_ptr_q - rd_ptr_q;

  assign intake_ready = run && piece_valid &&
      (piece_drop || (used < ptr_t'(NumSlots) && (!last_beat || !staged_full[piece_class])));
  assign w_ready = intake_ready && !fill;
  assign take = (w_valid || fill) && intake_ready;
  assign store = take && !piece_drop;
  assign piece_ready = take && last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      start_q     <= '0;
      wr_ptr_q    <= '0;
      drop_done_q <= 1'b0;
    end else begin
      drop_done_q <= take && piece_drop && last_beat;
      if (take) count_q <= last_beat ? '0 : count_q + 1'b1;
      if (take && count_q == '0) start_q <= slot_t'(wr_ptr_q);
      if (store) wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  assign drop_done = drop_done_q;

  gx_ram_1r1w #(
    .Depth(NumSlots),
    .Width(PayloadWidth)
  ) u_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (store),
    .wr_addr(slot_t'(wr_ptr_q)),
    .wr_data(fill ? '0 : {w_strb, w_data}),
    .rd_en  (ram_rd_en),
    .rd_addr(ram_rd_addr),
    .rd_data(ram_rd_data)
  );

  // Slot reclaim in ring order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q  <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (freed_q[slot_t'(rd_ptr_q)]) begin
        freed_q[slot_t'(rd_ptr_q)] <= 1'b0;
        rd_ptr_q                   <= rd_ptr_q + 1'b1;
      end
      if (ram_rd_en) freed_q[ram_rd_addr] <= 1'b1;
    end
  end

  // Staged queues per class. A queue that is not full stores the staged
  // entry into its tail in every cycle, so WVALID, which comes late behind
  // the converter's live sample, reaches only the pointers and the count.
  assign staged_entry.head = piece_head;
  assign staged_entry.slot = (count_q == '0) ? slot_t'(wr_ptr_q) : start_q;

  for (genvar c = 0; c < 2; c++) begin : g_class
    gx_fifo #(
      .Depth         (StagedDepth),
      .Width         (StagedWidth),
      .StoreWhileRoom(1'b1)
    ) u_staged (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (store && last_beat && piece_class == c[0]),
      .push_data(staged_entry),
      .pop      (staged_pop[c]),
      .valid    (staged_valid[c]),
      .front    (staged_front[c]),
      .full     (staged_full[c]),
      .count    (staged_count[c])
    );

    assign staged_head[c] = staged_front[c].head;
    assign staged_slot[c] = staged_front[c].slot;
  end

  logic unused_counts;
  assign unused_counts = ^staged_count;

`ifndef SYNTHESIS
  slot_t read_offset;
  assign read_offset = ram_rd_addr - slot_t'(rd_ptr_q);

  w_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready && !fill |=>
      w_valid || fill);

  w_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready && !fill |=> fill || $stable(
    {w_data, w_strb, w_last}
  ));

  w_last_matches_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !fill |-> w_last == (last_beat && (piece_drop || piece_head.split_last)));

  slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) used <= ptr_t'(NumSlots));

  read_of_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en |-> !freed_q[ram_rd_addr] && ptr_t'(read_offset) < used);
`endif

endmodule

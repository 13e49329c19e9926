// Write side of the target interface
//
// A write head reserves its slots in its class's share of the staging RAM and
// queues its AW, and the data flits that follow are written into the RAM. An
// AW enters the AW output buffer once its piece is staged whole and its class
// may start a W burst, and its W beats are then read out into the W output
// buffer. A W beat is shown only once its AW has reached the head of the AW
// buffer. Writes queued when the port goes into reset are dropped instead.
// When a mesh-clock port is lost, the AW and W buffers are emptied and every
// count that their pops had moved is rebuilt from the W order queue.
module gx_tgt_wr
  import gx_pkg::*;
  import gx_conv_pkg::*;
  import gx_tgt_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter gx_ep_width_e PortWidth = EpWidth128,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned EntryWidth = (Cfg.RetIdShare > 1) ? $clog2(Cfg.RetIdShare) : 1
) (
  input  logic                                                         clk,
  input  logic                                                         rst_n,
  input  logic                                                         ep_in_reset,
  input  logic                                                         port_lost,
  // dispatch from the ejection buffers, [class] with 0 for bulk
  input  logic                   [                1:0]                 write_go,
  input  gx_head_t               [                1:0]                 write_head,
  input  logic                   [                1:0][EntryWidth-1:0] write_entry,
  input  logic                   [                1:0]                 data_go,
  input  logic                   [                1:0]                 data_tail,
  input  logic                   [   PayloadWidth-1:0]                 data_payload,
  output logic                   [                1:0]                 stage_fits,
  output logic                   [                1:0]                 awq_full,
  output logic                                                         bulk_room_next,
  // writes loaded into the AW buffer or dropped
  output logic                                                         wr_alloc_valid,
  output logic                                                         wr_alloc_crit,
  output logic                                                         wr_alloc_drop,
  output logic                   [     EntryWidth-1:0]                 wr_alloc_entry,
  output gx_head_t                                                     wr_alloc_head,
  input  logic                   [                1:0]                 wr_tracker_free,
  input  logic                   [                1:0]                 wr_drop_free,
  // AXI AW and W
  output gx_axi_pkg::gx_axi_ax_t                                       aw,
  output logic                                                         aw_valid,
  input  logic                                                         aw_ready,
  input  logic                                                         aw_room,
  // the AW loaded in this cycle, in network beats, and W bursts still owed
  output logic                                                         aw_loaded,
  output gx_axi_pkg::gx_axi_ax_t                                       aw_loaded_ax,
  output logic                                                         w_owed,
  output logic                   [  Cfg.FlitWidth-1:0]                 w_data,
  output logic                   [Cfg.FlitWidth/8-1:0]                 w_strb,
  output logic                                                         w_last,
  output logic                                                         w_valid,
  input  logic                                                         w_ready
);

  localparam int unsigned Entries = Cfg.RetIdShare;
  localparam int unsigned Bulk = 0;
  localparam int unsigned Crit = 1;
  localparam int unsigned StageSlots = Cfg.WrStageBulk + Cfg.WrStageCrit;
  localparam int unsigned StageWidth = $clog2(StageSlots);
  localparam int unsigned ShareWidth = $clog2(StageSlots + 1);
  localparam int unsigned BeatsWidth = $clog2(MaxPacketBeats + 1);
  localparam int unsigned AwQueueBulk = (Cfg.WrStageBulk + 1) / 2;
  localparam int unsigned AwQueueCrit = Cfg.WrStageCrit;
  localparam int unsigned AwCountWidth = $clog2(AwQueueCrit + 1);
  localparam int unsigned AwDepth = 2;
  localparam int unsigned WDepth = 3;
  localparam int unsigned PendingWidth = 2;
  localparam int unsigned FlitLog = $clog2(Cfg.FlitWidth / 8);
  localparam int unsigned PortLog = port_bytes_log(PortWidth);

  // A bulk write also holds a slot for its head until its AW is presented
  if (Cfg.WrStageBulk < MaxPacketFlits) begin : g_bulk_share_check
    $error("The bulk write staging share must hold a %0d-flit packet", MaxPacketFlits);
  end
  if (Cfg.WrStageCrit < MaxPacketBeats) begin : g_crit_share_check
    $error("The critical write staging share must hold a %0d-beat piece", MaxPacketBeats);
  end

  typedef logic [StageWidth-1:0] stage_t;
  typedef logic [ShareWidth-1:0] share_t;
  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [AwCountWidth-1:0] aw_count_t;
  typedef logic [PendingWidth-1:0] pending_t;

  typedef struct packed {
    logic                    crit;
    logic                    last;
    logic [PayloadWidth-1:0] payload;
  } beat_t;

  // Staging accounting, [class]
  share_t [1:0] stage_used_q;
  share_t [1:0] stage_used_next;
  share_t [1:0] stage_used_rest;
  stage_t [1:0] stage_wr_q;
  stage_t [1:0] stage_rd_q;
  logic   [1:0] staged_q;
  beats_t [1:0] write_beats;

  for (genvar cls = 0; cls < 2; cls++) begin : g_fits
    localparam int unsigned Share = (cls == Crit) ? Cfg.WrStageCrit : Cfg.WrStageBulk;
    localparam int unsigned HeadSlots = (cls == Crit) ? 0 : 1;
    assign write_beats[cls] = beats_t'(write_head[cls].beats_m1) + 1'b1;
    assign stage_fits[cls]  = 32'(stage_used_q[cls]) + 32'(write_beats[cls]) + HeadSlots <= Share;
  end

  // AW queues, [class]. The critical one has an entry for every write that its
  // staging share can hold, since each takes at least one slot until its AW is
  // presented, so a critical write head never waits for it.
  logic            [1:0] awq_push;
  logic            [1:0] awq_pop;
  gx_tgt_request_t [1:0] awq_front;
  logic            [1:0] awq_valid;
  aw_count_t       [1:0] awq_count;

  assign awq_push = write_go;

  for (genvar cls = 0; cls < 2; cls++) begin : g_awq
    if (cls == Crit) begin : g_deep
      gx_tgt_queue #(
        .Depth(AwQueueCrit),
        .Width($bits(gx_tgt_request_t))
      ) u_awq (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (awq_push[cls]),
        .push_data(gx_tgt_request(write_head[cls], gx_tgt_entry_t'(write_entry[cls]))),
        .pop      (awq_pop[cls]),
        .front    (awq_front[cls]),
        .valid    (awq_valid[cls]),
        .full     (awq_full[cls]),
        .count    (awq_count[cls])
      );
    end else begin : g_flops
      logic [$clog2(AwQueueBulk+1)-1:0] count;

      gx_fifo #(
        .Depth(AwQueueBulk),
        .Width($bits(gx_tgt_request_t))
      ) u_awq (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (awq_push[cls]),
        .push_data(gx_tgt_request(write_head[cls], gx_tgt_entry_t'(write_entry[cls]))),
        .pop      (awq_pop[cls]),
        .front    (awq_front[cls]),
        .valid    (awq_valid[cls]),
        .full     (awq_full[cls]),
        .count    (count)
      );

      assign awq_count[cls] = aw_count_t'(count);
    end
  end

  // Writes queued at a port reset, counted from the queue front. They and every
  // write queued while the port is in reset are dropped instead of presented.
  aw_count_t [1:0] doomed_q;
  logic      [1:0] front_doomed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doomed_q <= '0;
    end else begin
      for (int cls = 0; cls < 2; cls++) begin
        if (ep_in_reset) begin
          doomed_q[cls] <= awq_count[cls] + aw_count_t'(awq_push[cls]) - aw_count_t'(awq_pop[cls]);
        end else if (awq_pop[cls] && front_doomed[cls]) begin
          doomed_q[cls] <= doomed_q[cls] - 1'b1;
        end
      end
    end
  end

  assign front_doomed = {doomed_q[Crit] != '0, doomed_q[Bulk] != '0};

  // AW buffer places. A bulk AW loads only into an empty buffer, so a critical
  // AW never waits behind a bulk one that is not yet presented.
  logic [$clog2(AwDepth+1)-1:0] aw_count;
  logic [$clog2(AwDepth+1)-1:0] aw_count_next;
  logic [                  1:0] aw_take;

  assign aw_take[Crit] = aw_room && 32'(aw_count) < AwDepth;
  assign aw_take[Bulk] = aw_room && aw_count == '0;

  // AW decisions, from registers only. A critical AW waits for the W burst of
  // the critical AW before it, a bulk AW for every W burst before it.
  pending_t       w_pending_q;
  pending_t       crit_w_pending_q;
  logic           crit_aw_go;
  logic           bulk_aw_go;
  logic     [1:0] w_idle;
  logic     [1:0] drop_go;
  logic           aw_load;

  assign w_idle[Crit] = crit_w_pending_q == '0;
  assign w_idle[Bulk] = w_pending_q == crit_w_pending_q;
  assign crit_aw_go = aw_take[Crit] && !ep_in_reset && awq_valid[Crit] && !front_doomed[Crit] &&
      staged_q[Crit] && w_idle[Crit] && wr_tracker_free[Crit];
  assign bulk_aw_go = aw_take[Bulk] && !ep_in_reset && !crit_aw_go && !drop_go[Crit] &&
      awq_valid[Bulk] && !front_doomed[Bulk] && staged_q[Bulk] && w_pending_q == '0 &&
      wr_tracker_free[Bulk];

  // A dropped write takes a write slot for its response but no tracker. Its
  // staging slots are freed at once, which keeps them in ring order only when
  // no W burst of its class is still being read out.
  assign drop_go[Crit] = awq_valid[Crit] && front_doomed[Crit] && staged_q[Crit] && w_idle[Crit] &&
      wr_drop_free[Crit] && !crit_aw_go;
  assign drop_go[Bulk] = awq_valid[Bulk] && front_doomed[Bulk] && staged_q[Bulk] && w_idle[Bulk] &&
      wr_drop_free[Bulk] && !crit_aw_go && !drop_go[Crit];

  assign aw_load = crit_aw_go || bulk_aw_go;
  assign aw_loaded = aw_load;
  assign aw_loaded_ax = gx_tgt_ax(
    wr_alloc_crit ? awq_front[Crit] : awq_front[Bulk], wr_alloc_crit, Entries, FlitLog, FlitLog
  );
  assign awq_pop = {crit_aw_go || drop_go[Crit], bulk_aw_go || drop_go[Bulk]};
  assign wr_alloc_valid = aw_load || |drop_go;
  assign wr_alloc_crit = crit_aw_go || drop_go[Crit];
  assign wr_alloc_drop = |drop_go;
  assign wr_alloc_entry = entry_t'(wr_alloc_crit ? awq_front[Crit].entry : awq_front[Bulk].entry);
  assign wr_alloc_head = gx_tgt_head(
    wr_alloc_crit ? awq_front[Crit] : awq_front[Bulk], MsgWriteReq
  );

  // AW buffer
  logic aw_pop;

  assign aw_pop = aw_valid && aw_ready;

  gx_head_buf #(
    .Depth(AwDepth),
    .Width($bits(gx_axi_pkg::gx_axi_ax_t))
  ) u_aw (
    .clk(clk),
    .rst_n(rst_n),
    .store(aw_load),
    .store_data(gx_tgt_ax(
      wr_alloc_crit ? awq_front[Crit] : awq_front[Bulk], wr_alloc_crit, Entries, PortLog, FlitLog
    )),
    .load(aw_load),
    .pop(aw_pop),
    .flush(port_lost),
    .valid(aw_valid),
    .head(aw),
    .count(aw_count),
    .count_next(aw_count_next)
  );

  // W bursts in AW order
  logic                      worder_valid;
  logic                      worder_full;
  logic   [             1:0] worder_count;
  logic                      worder_pop;
  logic   [             4:0] worder_front;
  logic                      w_read;
  logic                      w_read_cls;
  beats_t                    w_beat_q;
  logic                      w_inflight_q;
  logic                      w_inflight_crit_q;
  logic                      w_inflight_last_q;
  logic   [PayloadWidth-1:0] stage_rdata;

  gx_fifo #(
    .Depth(2),
    .Width(5)
  ) u_worder (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (aw_load),
    .push_data({wr_alloc_crit, wr_alloc_head.beats_m1}),
    .pop      (worder_pop),
    .front    (worder_front),
    .valid    (worder_valid),
    .full     (worder_full),
    .count    (worder_count)
  );

  // Critical bursts in the W order queue
  logic [1:0] worder_crit_q;
  logic [1:0] worder_crit_next;
  logic [1:0] unread;
  logic [1:0] crit_unread;

  assign worder_crit_next = worder_crit_q + 2'(crit_aw_go) - 2'(worder_pop && w_read_cls);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) worder_crit_q <= '0;
    else worder_crit_q <= worder_crit_next;
  end

  // W buffer, read ahead from the staging RAM so that a burst streams while
  // WREADY stays high
  logic                         wbuf_pop;
  logic                         wbuf_valid;
  beat_t                        wbuf_head;
  logic  [$clog2(WDepth+1)-1:0] wbuf_count;
  logic  [$clog2(WDepth+1)-1:0] wbuf_count_next;

  assign w_read_cls = worder_front[4];
  assign w_read     = worder_valid && 32'(wbuf_count) + 32'(w_inflight_q) < WDepth;
  assign worder_pop = w_read && w_beat_q == beats_t'(worder_front[3:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q          <= '0;
      w_inflight_q      <= 1'b0;
      w_inflight_crit_q <= 1'b0;
      w_inflight_last_q <= 1'b0;
    end else begin
      w_inflight_q      <= w_read;
      w_inflight_crit_q <= w_read_cls;
      w_inflight_last_q <= worder_pop;
      if (worder_pop) w_beat_q <= '0;
      else if (w_read) w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // Staging RAM, bulk share first
  logic   stage_we;
  stage_t stage_waddr;
  logic   data_cls;

  assign data_cls = data_go[Crit];
  assign stage_we = |data_go;
  assign stage_waddr = stage_wr_q[data_cls] + ((data_cls == 1'b1) ? stage_t'(Cfg.WrStageBulk) : '0);

  gx_ram_1r1w #(
    .Depth(StageSlots),
    .Width(PayloadWidth)
  ) u_stage (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (stage_we),
    .wr_addr(stage_waddr),
    .wr_data(data_payload),
    .rd_en  (w_read),
    .rd_addr(stage_rd_q[w_read_cls] + (w_read_cls ? stage_t'(Cfg.WrStageBulk) : '0)),
    .rd_data(stage_rdata)
  );

  gx_head_buf #(
    .Depth(WDepth),
    .Width($bits(beat_t))
  ) u_w (
    .clk       (clk),
    .rst_n     (rst_n),
    .store     (w_inflight_q),
    .store_data({w_inflight_crit_q, w_inflight_last_q, stage_rdata}),
    .load      (w_inflight_q),
    .pop       (wbuf_pop),
    .flush     (port_lost),
    .valid     (wbuf_valid),
    .head      (wbuf_head),
    .count     (wbuf_count),
    .count_next(wbuf_count_next)
  );

  // A W beat is shown only once its AW has reached the head of the AW buffer,
  // so the subordinate never sees W ahead of its AW. We count the AWs that
  // reached the head and whose W burst is not yet complete, and keep WVALID
  // in a register of its own.
  //
  // The port's READYs pop the AW and W buffers, and a port reset can tear a
  // pop between these registers. When the port is lost, the bursts still in
  // the W order queue are all that is owed, and with the AW buffer empty each
  // of them has its AW ahead. A burst whose last beat is read in that cycle
  // still counts, since the beat lands in the emptied W buffer.
  assign unread      = worder_count + 2'(aw_load);
  assign crit_unread = worder_crit_q + 2'(crit_aw_go);

  logic       w_done;
  logic       w_done_crit;
  logic       aw_new_head;
  logic [2:0] ahead_q;
  logic [2:0] ahead_next;
  logic       w_valid_q;

  assign w_done = w_valid_q && w_ready && wbuf_head.last;
  assign w_done_crit = w_done && wbuf_head.crit;
  assign wbuf_pop = w_valid_q && w_ready;
  assign aw_new_head = aw_count_next != '0 && (aw_pop || !aw_valid);
  assign ahead_next = ahead_q + 3'(aw_new_head) - 3'(w_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q   <= '0;
      w_valid_q <= 1'b0;
    end else if (port_lost) begin
      ahead_q   <= 3'(unread);
      w_valid_q <= 1'b0;
    end else begin
      ahead_q   <= ahead_next;
      w_valid_q <= wbuf_count_next != '0 && ahead_next != '0;
    end
  end

  assign w_valid = w_valid_q;
  assign w_data  = wbuf_head.payload[Cfg.FlitWidth-1:0];
  assign w_strb  = wbuf_head.payload[Cfg.FlitWidth+:Cfg.FlitWidth/8];
  assign w_last  = wbuf_head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_pending_q      <= '0;
      crit_w_pending_q <= '0;
    end else if (port_lost) begin
      w_pending_q      <= pending_t'(unread);
      crit_w_pending_q <= pending_t'(crit_unread);
    end else begin
      w_pending_q      <= w_pending_q + pending_t'(aw_load) - pending_t'(w_done);
      crit_w_pending_q <= crit_w_pending_q + pending_t'(crit_aw_go) - pending_t'(w_done_crit);
    end
  end

  assign w_owed = w_pending_q != '0;

  // Room for a whole bulk packet after this cycle, with and without a bulk
  // write head taken in it, so that the dispatch only picks between the two
  logic room_kept;
  logic room_taken;

  assign room_kept = 32'(stage_used_rest[Bulk]) + MaxPacketFlits <= Cfg.WrStageBulk;
  assign room_taken = 32'(stage_used_rest[Bulk]) + 32'(write_beats[Bulk]) + 1 + MaxPacketFlits <=
      Cfg.WrStageBulk;
  assign bulk_room_next = write_go[Bulk] ? room_taken : room_kept;

  // Staging pointers and counts, [class]
  for (genvar cls = 0; cls < 2; cls++) begin : g_stage
    localparam int unsigned Share = (cls == Crit) ? Cfg.WrStageCrit : Cfg.WrStageBulk;
    localparam int unsigned HeadSlots = (cls == Crit) ? 0 : 1;
    logic                       data_out;
    logic [     ShareWidth-1:0] beats_in;
    logic [     ShareWidth-1:0] beats_dropped;
    logic [       StageWidth:0] skip_sum;
    logic [$clog2(Share+1)-1:0] staged_count_q;

    assign data_out = w_read && w_read_cls == cls[0];
    assign beats_in = write_go[cls] ? ShareWidth'(write_beats[cls]) + ShareWidth'(HeadSlots) : '0;
    assign beats_dropped = drop_go[cls] ? ShareWidth'(awq_front[cls].beats_m1) + 1'b1 : '0;
    assign stage_used_rest[cls] = stage_used_q[cls] - share_t'(awq_pop[cls] && HeadSlots != 0) -
        share_t'(data_out) - beats_dropped;
    assign stage_used_next[cls] = stage_used_rest[cls] + beats_in;
    assign skip_sum = (StageWidth + 1)'(stage_rd_q[cls]) + (StageWidth + 1)'(beats_dropped);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_used_q[cls] <= '0;
        stage_wr_q[cls]   <= '0;
        stage_rd_q[cls]   <= '0;
        staged_count_q    <= '0;
      end else begin
        stage_used_q[cls] <= stage_used_next[cls];
        if (data_go[cls]) begin
          stage_wr_q[cls] <= (stage_wr_q[cls] == stage_t'(Share - 1)) ? '0 : stage_wr_q[cls] + 1'b1;
        end
        if (data_out) begin
          stage_rd_q[cls] <= (stage_rd_q[cls] == stage_t'(Share - 1)) ? '0 : stage_rd_q[cls] + 1'b1;
        end else if (drop_go[cls]) begin
          stage_rd_q[cls] <= (skip_sum >= (StageWidth + 1)'(Share)) ?
              stage_t'(skip_sum - (StageWidth + 1)'(Share)) : stage_t'(skip_sum);
        end
        staged_count_q <= staged_count_q + ($clog2(
          Share + 1
        ))'(data_tail[cls]) - ($clog2(
          Share + 1
        ))'(awq_pop[cls]);
      end
    end

    assign staged_q[cls] = staged_count_q != '0;

`ifndef SYNTHESIS
    a_stage_used_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(stage_used_q[cls]) <= Share);
    a_drop_no_read :
    assert property (@(posedge clk) disable iff (!rst_n) drop_go[cls] |-> !data_out);
    a_doomed_range :
    assert property (@(posedge clk) disable iff (!rst_n) doomed_q[cls] <= awq_count[cls]);
    // Every write in the AW queue holds at least one slot of its share
    a_awq_within_share :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(awq_count[cls]) <= 32'(stage_used_q[cls]));
`endif
  end

  // Occupancy seen only by the checks below
  logic unused_counts;
  assign unused_counts = ^{worder_count, awq_count, wbuf_valid};

`ifndef SYNTHESIS
  a_aw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
    aw
  ));
  a_w_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
    {w_data, w_strb, w_last}
  ));
  a_aw_no_lock :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> !aw.lock);
  a_w_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n) w_pending_q <= 2 && crit_w_pending_q <= 1);
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_pending_q != '0 && ahead_q != '0);
  a_w_shown_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> wbuf_valid);
  a_worder_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> !worder_full);
  a_bulk_aw_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_aw_go |-> aw_count == '0);
  a_crit_write_awq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_go[Crit] |-> !awq_full[Crit] || awq_pop[Crit]);
  a_all_doomed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    ep_in_reset
  ) |-> doomed_q == awq_count);
  a_no_aw_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> !ep_in_reset);
  a_ahead_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ahead_q) <= 32'(w_pending_q));

  // What a lost port rebuilds agrees with the pops at every other time. The
  // W bursts whose last beat has left the order queue are counted here.
  logic [1:0] lasts_out_q;
  logic [1:0] crit_lasts_out_q;
  logic       last_in;

  assign last_in = w_inflight_q && w_inflight_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lasts_out_q      <= '0;
      crit_lasts_out_q <= '0;
    end else if (port_lost) begin
      lasts_out_q      <= 2'(worder_pop);
      crit_lasts_out_q <= 2'(worder_pop && w_read_cls);
    end else begin
      lasts_out_q      <= lasts_out_q + 2'(worder_pop) - 2'(w_done);
      crit_lasts_out_q <= crit_lasts_out_q + 2'(worder_pop && w_read_cls) - 2'(w_done_crit);
    end
  end

  a_pending_rebuilt :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(w_pending_q) == 32'(worder_count) + 32'(lasts_out_q));
  a_crit_pending_rebuilt :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(crit_w_pending_q) == 32'(worder_crit_q) + 32'(crit_lasts_out_q));
  a_ahead_rebuilt :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ahead_q) + ((aw_count > 1) ? 32'(aw_count) - 1 : 0) == 32'(w_pending_q));
  a_w_valid_rebuilt :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid_q == (wbuf_count != '0 && ahead_q != '0));
  a_last_in_counted :
  assert property (@(posedge clk) disable iff (!rst_n) last_in |-> lasts_out_q != '0);
`endif

endmodule

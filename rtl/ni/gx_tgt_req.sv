// Request side of the target interface
//
// Each request VC has an ejection buffer whose front is decoded in place. One
// flit a cycle is dispatched, critical first: a read head takes its return-ID
// entry and goes straight into the AR register, or for a critical read into
// the critical read queue when that queue is not empty or the register or the
// critical staging share is busy. A write head reserves its staging slots and
// queues its AW, and the data flits that follow are written into the write
// staging RAM. An AW is presented once its piece is staged whole, and the W
// beats follow from the RAM. Writes still queued when the port goes into
// reset are answered without being presented.
module gx_tgt_req
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned EntryWidth = (Cfg.RetIdShare > 1) ? $clog2(Cfg.RetIdShare) : 1,
  localparam int unsigned RoomWidth = $clog2(Cfg.RespStageSlots + 1),
  localparam int unsigned SourceWidth = 2 * CoordWidth
) (
  input  logic                                                           clk,
  input  logic                                                           rst_n,
  // ejected requests
  input  gx_flit_ctl_t                                                   ej_ctl,
  input  logic                   [   PayloadWidth-1:0]                   ej_payload,
  output logic                   [         NumVcs-1:0]                   ej_credit,
  // return-ID tables, [class] with 0 for bulk
  output logic                   [                1:0][ SourceWidth-1:0] lookup_source,
  output logic                   [                1:0][LocalIdWidth-1:0] lookup_id,
  input  logic                   [                1:0]                   rd_lookup_ok,
  input  logic                   [                1:0][  EntryWidth-1:0] rd_lookup_entry,
  input  logic                   [                1:0]                   wr_lookup_ok,
  input  logic                   [                1:0][  EntryWidth-1:0] wr_lookup_entry,
  output logic                   [                1:0]                   rd_table_alloc,
  output logic                   [                1:0]                   wr_table_alloc,
  output logic                   [                1:0]                   wr_table_last,
  // reads and writes presented at the port
  output logic                                                           rd_alloc_valid,
  output logic                                                           rd_alloc_crit,
  output logic                   [     EntryWidth-1:0]                   rd_alloc_entry,
  output gx_head_t                                                       rd_alloc_head,
  input  logic                   [                1:0][   RoomWidth-1:0] rd_room,
  output logic                                                           wr_alloc_valid,
  output logic                                                           wr_alloc_crit,
  output logic                   [     EntryWidth-1:0]                   wr_alloc_entry,
  output gx_head_t                                                       wr_alloc_head,
  input  logic                   [                1:0]                   wr_tracker_free,
  output logic                                                           wr_alloc_drop,
  input  logic                   [                1:0]                   wr_drop_free,
  // port in reset, from the converter
  input  logic                                                           ep_in_reset,
  // AXI AR, AW and W at the flit width
  output gx_axi_pkg::gx_axi_ax_t                                         ar,
  output logic                                                           ar_valid,
  input  logic                                                           ar_ready,
  output gx_axi_pkg::gx_axi_ax_t                                         aw,
  output logic                                                           aw_valid,
  input  logic                                                           aw_ready,
  output logic                   [  Cfg.FlitWidth-1:0]                   w_data,
  output logic                   [Cfg.FlitWidth/8-1:0]                   w_strb,
  output logic                                                           w_last,
  output logic                                                           w_valid,
  input  logic                                                           w_ready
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
  localparam int unsigned PendingWidth = 2;
  localparam int unsigned WFifoDepth = 3;

  // A bulk write also holds a slot for its head until its AW is presented
  if (Cfg.WrStageBulk < MaxPacketFlits) begin : g_bulk_share_check
    $error("The bulk write staging share must hold a %0d-flit packet", MaxPacketFlits);
  end
  if (Cfg.WrStageCrit < MaxPacketBeats) begin : g_crit_share_check
    $error("The critical write staging share must hold a %0d-beat piece", MaxPacketBeats);
  end
  if (Cfg.CritReadQueue < Cfg.RetIdShare) begin : g_crq_check
    $error("CritReadQueue %0d is below RetIdShare %0d", Cfg.CritReadQueue, Cfg.RetIdShare);
  end

  typedef logic [StageWidth-1:0] stage_t;
  typedef logic [ShareWidth-1:0] share_t;
  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [EntryWidth-1:0] entry_t;

  // The head fields that a request needs after the ejection buffer
  typedef struct packed {
    logic [AddrWidth-1:0]    addr;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic                    split_first;
    logic                    split_last;
    logic [3:0]              beats_m1;
    logic [TagWidth-1:0]     tag;
    logic [LocalIdWidth-1:0] local_id;
    gx_coord_t               src_x;
    gx_coord_t               src_y;
    entry_t                  entry;
  } request_t;

  typedef struct packed {
    logic                    head;
    logic                    tail;
    logic [PayloadWidth-1:0] payload;
  } flit_t;

  typedef struct packed {
    logic                    crit;
    logic                    last;
    logic [PayloadWidth-1:0] payload;
  } beat_t;

  // The request fields of the head are read, the routing fields are not
  // verilator lint_off UNUSEDSIGNAL
  function automatic gx_axi_pkg::gx_axi_ax_t ax_of(gx_head_t head, logic crit, entry_t entry);
    gx_axi_pkg::gx_axi_ax_t ax;
    ax = '0;
    ax.id    = crit ? gx_axi_pkg::IdWidth'(Entries) + gx_axi_pkg::IdWidth'(entry)
                    : gx_axi_pkg::IdWidth'(entry);
    ax.addr = head.addr;
    ax.len = 8'(head.beats_m1);
    ax.size = head.size;
    ax.burst = head.burst;
    ax.lock = 1'b0;
    ax.cache = head.cache;
    ax.prot = head.prot;
    ax.qos = head.qos;
    return ax;
  endfunction

  function automatic request_t request_of(gx_head_t head, entry_t entry);
    request_t request;
    request.addr        = head.addr;
    request.size        = head.size;
    request.burst       = head.burst;
    request.cache       = head.cache;
    request.prot        = head.prot;
    request.qos         = head.qos;
    request.split_first = head.split_first;
    request.split_last  = head.split_last;
    request.beats_m1    = head.beats_m1;
    request.tag         = head.tag;
    request.local_id    = head.local_id;
    request.src_x       = head.src_x;
    request.src_y       = head.src_y;
    request.entry       = entry;
    return request;
  endfunction

  function automatic gx_head_t head_of(request_t request);
    gx_head_t head;
    head             = '0;
    head.addr        = request.addr;
    head.size        = request.size;
    head.burst       = request.burst;
    head.cache       = request.cache;
    head.prot        = request.prot;
    head.qos         = request.qos;
    head.split_first = request.split_first;
    head.split_last  = request.split_last;
    head.beats_m1    = request.beats_m1;
    head.tag         = request.tag;
    head.local_id    = request.local_id;
    head.src_x       = request.src_x;
    head.src_y       = request.src_y;
    head.msg         = MsgReadReq;
    return head;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Ejection buffers, [class]
  logic     [1:0]                            ej_push;
  logic     [1:0]                            ej_pop;
  flit_t    [1:0]                            front;
  logic     [1:0]                            front_valid;
  gx_head_t [1:0]                            front_head;
  logic     [1:0]                            ej_pop_q;
  logic     [1:0]                            ej_full;
  logic     [1:0][$clog2(Cfg.VcDepth+1)-1:0] ej_count;

  for (genvar cls = 0; cls < 2; cls++) begin : g_ej
    localparam gx_vc_t Vc = (cls == Crit) ? VcReqCrit : VcReqBulk;

    assign ej_push[cls] = ej_ctl.valid && ej_ctl.vc == Vc;

    gx_fifo #(
      .Depth(Cfg.VcDepth),
      .Width($bits(flit_t))
    ) u_ej (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ej_push[cls]),
      .push_data({ej_ctl.head, ej_ctl.tail, ej_payload}),
      .pop      (ej_pop[cls]),
      .front    (front[cls]),
      .valid    (front_valid[cls]),
      .full     (ej_full[cls]),
      .count    (ej_count[cls])
    );

    assign front_head[cls]    = gx_head_t'(front[cls].payload[HeadWidth-1:0]);
    assign lookup_source[cls] = {front_head[cls].src_x, front_head[cls].src_y};
    assign lookup_id[cls]     = front_head[cls].local_id;
  end

  // One credit per flit that leaves a buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ej_pop_q <= '0;
    else ej_pop_q <= ej_pop;
  end

  // We keep back the credit of a bulk tail while the bulk staging share has no room for a
  // whole packet, so the router grants the next bulk head only once its packet can stream in.
  // Otherwise that head waits in the ejection buffer with its packet stalled across the mesh.
  logic bulk_tail_q;
  logic bulk_room_q;
  logic bulk_owed_q;
  logic bulk_credit;

  assign bulk_credit = (ej_pop_q[Bulk] && (!bulk_tail_q || bulk_room_q)) ||
      (bulk_owed_q && bulk_room_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_tail_q <= 1'b0;
      bulk_owed_q <= 1'b0;
    end else begin
      bulk_tail_q <= ej_pop[Bulk] && front[Bulk].tail;
      if (ej_pop_q[Bulk] && bulk_tail_q && !bulk_room_q) bulk_owed_q <= 1'b1;
      else if (bulk_room_q) bulk_owed_q <= 1'b0;
    end
  end

  always_comb begin
    ej_credit            = '0;
    ej_credit[VcReqCrit] = ej_pop_q[Crit];
    ej_credit[VcReqBulk] = bulk_credit;
  end

  // Write staging accounting, [class]
  share_t [1:0] stage_used_q;
  share_t [1:0] stage_used_next;
  stage_t [1:0] stage_wr_q;
  stage_t [1:0] stage_rd_q;
  beats_t [1:0] data_left_q;
  logic   [1:0] staged_q;

  // Front decode
  logic   [1:0] is_data;
  logic   [1:0] is_read;
  logic   [1:0] is_write;
  beats_t [1:0] front_beats;
  logic   [1:0] stage_fits;
  logic   [1:0] read_fits;

  for (genvar cls = 0; cls < 2; cls++) begin : g_decode
    localparam int unsigned Share = (cls == Crit) ? Cfg.WrStageCrit : Cfg.WrStageBulk;
    assign is_data[cls] = front_valid[cls] && data_left_q[cls] != '0;
    assign is_read[cls]     = front_valid[cls] && data_left_q[cls] == '0 &&
        front_head[cls].msg == MsgReadReq;
    assign is_write[cls]    = front_valid[cls] && data_left_q[cls] == '0 &&
        front_head[cls].msg == MsgWriteReq;
    assign front_beats[cls] = beats_t'(front_head[cls].beats_m1) + 1'b1;
    assign stage_fits[cls] = 32'(stage_used_q[cls]) + 32'(front_beats[cls]) +
        ((cls == Crit) ? 0 : 1) <= Share;
    assign read_fits[cls] = RoomWidth'(front_beats[cls]) <= rd_room[cls];
  end

  // Critical read queue
  logic                                       crq_push;
  logic                                       crq_pop;
  request_t                                   crq_front;
  logic                                       crq_valid;
  logic                                       crq_full;
  logic     [$clog2(Cfg.CritReadQueue+1)-1:0] crq_count;

  gx_tgt_queue #(
    .Depth(Cfg.CritReadQueue),
    .Width($bits(request_t))
  ) u_crit_reads (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (crq_push),
    .push_data(request_of(front_head[Crit], rd_lookup_entry[Crit])),
    .pop      (crq_pop),
    .front    (crq_front),
    .valid    (crq_valid),
    .full     (crq_full),
    .count    (crq_count)
  );

  // AW queues, [class]. The critical one has an entry for every write that its
  // staging share can hold, since each takes at least one slot until its AW is
  // presented, so a critical write head never waits for it.
  localparam int unsigned AwCountWidth = $clog2(AwQueueCrit + 1);

  typedef logic [AwCountWidth-1:0] aw_count_t;

  logic      [1:0] awq_push;
  logic      [1:0] awq_pop;
  request_t  [1:0] awq_front;
  logic      [1:0] awq_valid;
  logic      [1:0] awq_full;
  aw_count_t [1:0] awq_count;

  for (genvar cls = 0; cls < 2; cls++) begin : g_awq
    if (cls == Crit) begin : g_deep
      gx_tgt_queue #(
        .Depth(AwQueueCrit),
        .Width($bits(request_t))
      ) u_awq (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (awq_push[cls]),
        .push_data(request_of(front_head[cls], wr_lookup_entry[cls])),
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
        .Width($bits(request_t))
      ) u_awq (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (awq_push[cls]),
        .push_data(request_of(front_head[cls], wr_lookup_entry[cls])),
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

  // AR decisions
  logic ar_valid_q;
  logic ar_free;
  logic crq_go;
  logic crit_direct;
  logic crit_read_go;
  logic bulk_read_go;
  logic crq_fits;

  assign ar_free      = !ar_valid_q || ar_ready;
  assign crq_fits     = RoomWidth'(beats_t'(crq_front.beats_m1) + 1'b1) <= rd_room[Crit];
  assign crq_go       = crq_valid && ar_free && crq_fits;
  assign crit_direct  = !crq_valid && ar_free && read_fits[Crit];
  assign crit_read_go = is_read[Crit] && rd_lookup_ok[Crit] && (crit_direct || !crq_full);
  assign crq_push     = crit_read_go && !crit_direct;
  assign crq_pop      = crq_go;

  // Dispatch, one flit a cycle and critical first
  logic [1:0] write_go;
  logic [1:0] data_go;
  logic       crit_go;

  for (genvar cls = 0; cls < 2; cls++) begin : g_go
    assign write_go[cls] = is_write[cls] && wr_lookup_ok[cls] && stage_fits[cls] &&
        (cls == Crit || (!awq_full[cls] && !crit_go));
    assign data_go[cls] = is_data[cls] && (cls == Crit || !crit_go);
  end

  assign crit_go = crit_read_go || write_go[Crit] || data_go[Crit];
  assign bulk_read_go = !crit_go && is_read[Bulk] && rd_lookup_ok[Bulk] && read_fits[Bulk] &&
      ar_free && !crq_go;

  assign ej_pop[Crit] = crit_go;
  assign ej_pop[Bulk] = bulk_read_go || write_go[Bulk] || data_go[Bulk];

  assign rd_table_alloc = {crit_read_go, bulk_read_go};
  assign wr_table_alloc = write_go;
  assign wr_table_last = {front_head[Crit].split_last, front_head[Bulk].split_last};
  assign awq_push = write_go;

  // AR register
  gx_axi_pkg::gx_axi_ax_t ar_q;

  always_comb begin
    rd_alloc_valid = crq_go || (crit_read_go && crit_direct) || bulk_read_go;
    rd_alloc_crit  = crq_go || (crit_read_go && crit_direct);
    if (crq_go) begin
      rd_alloc_entry = crq_front.entry;
      rd_alloc_head  = head_of(crq_front);
    end else if (crit_read_go && crit_direct) begin
      rd_alloc_entry = rd_lookup_entry[Crit];
      rd_alloc_head  = front_head[Crit];
    end else begin
      rd_alloc_entry = rd_lookup_entry[Bulk];
      rd_alloc_head  = front_head[Bulk];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else if (rd_alloc_valid) begin
      ar_valid_q <= 1'b1;
      ar_q       <= ax_of(rd_alloc_head, rd_alloc_crit, rd_alloc_entry);
    end else if (ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar       = ar_q;
  assign ar_valid = ar_valid_q;

  // Write data into the staging RAM
  logic   stage_we;
  stage_t stage_waddr;
  logic   data_cls;

  assign data_cls = data_go[Crit];
  assign stage_we = |data_go;
  assign stage_waddr = stage_wr_q[data_cls] + ((data_cls == 1'b1) ? stage_t'(Cfg.WrStageBulk) : '0);

  // AW decisions
  logic                                      aw_valid_q;
  logic                                      aw_free;
  logic                   [PendingWidth-1:0] w_pending_q;
  logic                   [PendingWidth-1:0] crit_w_pending_q;
  logic                                      w_done;
  logic                                      w_done_crit;
  logic                                      crit_aw_go;
  logic                                      bulk_aw_go;
  logic                   [             1:0] w_idle;
  logic                   [             1:0] drop_go;
  logic                                      aw_load;
  gx_axi_pkg::gx_axi_ax_t                    aw_q;

  assign aw_free = !aw_valid_q || aw_ready;
  assign crit_aw_go = aw_free && !ep_in_reset && awq_valid[Crit] && !front_doomed[Crit] &&
      staged_q[Crit] &&
      (crit_w_pending_q == '0 || (crit_w_pending_q == PendingWidth'(1) && w_done_crit)) &&
      wr_tracker_free[Crit];
  assign bulk_aw_go = aw_free && !ep_in_reset && !crit_aw_go && !drop_go[Crit] &&
      awq_valid[Bulk] && !front_doomed[Bulk] && staged_q[Bulk] &&
      (w_pending_q == '0 || (w_pending_q == PendingWidth'(1) && w_done)) && wr_tracker_free[Bulk];

  // A dropped write takes a write slot for its response but no tracker. Its
  // staging slots are freed at once, which keeps them in ring order only when
  // no W burst of its class is still being read out.
  assign w_idle[Crit] = crit_w_pending_q == '0;
  assign w_idle[Bulk] = w_pending_q == crit_w_pending_q;
  assign drop_go[Crit] = awq_valid[Crit] && front_doomed[Crit] && staged_q[Crit] && w_idle[Crit] &&
      wr_drop_free[Crit] && !crit_aw_go;
  assign drop_go[Bulk] = awq_valid[Bulk] && front_doomed[Bulk] && staged_q[Bulk] && w_idle[Bulk] &&
      wr_drop_free[Bulk] && !crit_aw_go && !drop_go[Crit];

  assign aw_load = crit_aw_go || bulk_aw_go;
  assign awq_pop = {crit_aw_go || drop_go[Crit], bulk_aw_go || drop_go[Bulk]};
  assign wr_alloc_valid = aw_load || |drop_go;
  assign wr_alloc_crit = crit_aw_go || drop_go[Crit];
  assign wr_alloc_drop = |drop_go;
  assign wr_alloc_entry = wr_alloc_crit ? awq_front[Crit].entry : awq_front[Bulk].entry;
  assign wr_alloc_head = head_of(wr_alloc_crit ? awq_front[Crit] : awq_front[Bulk]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_q       <= ax_of(wr_alloc_head, wr_alloc_crit, wr_alloc_entry);
    end else if (aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw       = aw_q;
  assign aw_valid = aw_valid_q;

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
  logic   [             1:0] wfifo_count;
  beat_t                     wfifo_front;
  logic                      wfifo_valid;
  logic                      wfifo_full;
  logic                      w_pop;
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

  assign w_read_cls = worder_front[4];
  assign w_read     = worder_valid && 32'(wfifo_count) + 32'(w_inflight_q) < WFifoDepth;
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

  gx_ram_1r1w #(
    .Depth(StageSlots),
    .Width(PayloadWidth)
  ) u_stage (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (stage_we),
    .wr_addr(stage_waddr),
    .wr_data(front[data_cls].payload),
    .rd_en  (w_read),
    .rd_addr(stage_rd_q[w_read_cls] + (w_read_cls ? stage_t'(Cfg.WrStageBulk) : '0)),
    .rd_data(stage_rdata)
  );

  gx_fifo #(
    .Depth(WFifoDepth),
    .Width($bits(beat_t))
  ) u_wfifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (w_inflight_q),
    .push_data({w_inflight_crit_q, w_inflight_last_q, stage_rdata}),
    .pop      (w_pop),
    .front    (wfifo_front),
    .valid    (wfifo_valid),
    .full     (wfifo_full),
    .count    (wfifo_count)
  );

  assign w_valid     = wfifo_valid;
  assign w_data      = wfifo_front.payload[Cfg.FlitWidth-1:0];
  assign w_strb      = wfifo_front.payload[Cfg.FlitWidth+:Cfg.FlitWidth/8];
  assign w_last      = wfifo_front.last;
  assign w_pop       = wfifo_valid && w_ready;
  assign w_done      = w_pop && wfifo_front.last;
  assign w_done_crit = w_done && wfifo_front.crit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_pending_q      <= '0;
      crit_w_pending_q <= '0;
    end else begin
      w_pending_q <= w_pending_q + PendingWidth'(aw_load) - PendingWidth'(w_done);
      crit_w_pending_q <= crit_w_pending_q + PendingWidth'(crit_aw_go) - PendingWidth'(w_done_crit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bulk_room_q <= 1'b1;
    else bulk_room_q <= 32'(stage_used_next[Bulk]) + MaxPacketFlits <= Cfg.WrStageBulk;
  end

  // Staging pointers and counts, [class]
  for (genvar cls = 0; cls < 2; cls++) begin : g_stage
    localparam int unsigned Share = (cls == Crit) ? Cfg.WrStageCrit : Cfg.WrStageBulk;
    localparam int unsigned HeadSlots = (cls == Crit) ? 0 : 1;
    logic                       data_in;
    logic                       data_out;
    logic [     ShareWidth-1:0] beats_in;
    logic [     ShareWidth-1:0] beats_dropped;
    logic [       StageWidth:0] skip_sum;
    logic [$clog2(Share+1)-1:0] staged_count_q;

    assign data_in = data_go[cls];
    assign data_out = w_read && w_read_cls == cls[0];
    assign beats_in = write_go[cls] ? ShareWidth'(front_beats[cls]) + ShareWidth'(HeadSlots) : '0;
    assign beats_dropped = drop_go[cls] ? ShareWidth'(awq_front[cls].beats_m1) + 1'b1 : '0;
    assign stage_used_next[cls] = stage_used_q[cls] + beats_in -
        share_t'(awq_pop[cls] && HeadSlots != 0) - share_t'(data_out) - beats_dropped;
    assign skip_sum = (StageWidth + 1)'(stage_rd_q[cls]) + (StageWidth + 1)'(beats_dropped);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_used_q[cls] <= '0;
        stage_wr_q[cls]   <= '0;
        stage_rd_q[cls]   <= '0;
        data_left_q[cls]  <= '0;
        staged_count_q    <= '0;
      end else begin
        stage_used_q[cls] <= stage_used_next[cls];
        if (data_in) begin
          stage_wr_q[cls] <= (stage_wr_q[cls] == stage_t'(Share - 1)) ? '0 : stage_wr_q[cls] + 1'b1;
        end
        if (data_out) begin
          stage_rd_q[cls] <= (stage_rd_q[cls] == stage_t'(Share - 1)) ? '0 : stage_rd_q[cls] + 1'b1;
        end else if (drop_go[cls]) begin
          stage_rd_q[cls] <= (skip_sum >= (StageWidth + 1)'(Share)) ?
              stage_t'(skip_sum - (StageWidth + 1)'(Share)) : stage_t'(skip_sum);
        end
        if (write_go[cls]) data_left_q[cls] <= front_beats[cls];
        else if (data_in) data_left_q[cls] <= data_left_q[cls] - 1'b1;
        staged_count_q <= staged_count_q + ($clog2(
          Share + 1
        ))'(data_in && data_left_q[cls] == beats_t'(1)) - ($clog2(
          Share + 1
        ))'(awq_pop[cls]);
      end
    end

    assign staged_q[cls] = staged_count_q != '0;

`ifndef SYNTHESIS
    a_stage_used_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(stage_used_q[cls]) <= Share);
    a_data_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_in |-> !front[cls].head && front[cls].tail == (data_left_q[cls] == beats_t'(1)));
    a_head_position :
    assert property (@(posedge clk) disable iff (!rst_n)
        front_valid[cls] && data_left_q[cls] == '0 |-> front[cls].head);
    a_request_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        front_valid[cls] && data_left_q[cls] == '0 |->
        front_head[cls].msg inside {MsgReadReq, MsgWriteReq});
    a_read_one_flit :
    assert property (@(posedge clk) disable iff (!rst_n) is_read[cls] |-> front[cls].tail);
    a_ej_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ej_push[cls] |-> !ej_full[cls] || ej_pop[cls]);
    a_drop_no_read :
    assert property (@(posedge clk) disable iff (!rst_n) drop_go[cls] |-> !data_out);
    a_doomed_range :
    assert property (@(posedge clk) disable iff (!rst_n) doomed_q[cls] <= awq_count[cls]);
    // Every write in the AW queue holds at least one slot of its share
    a_awq_within_share :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(awq_count[cls]) <= 32'(stage_used_q[cls]));
`endif
  end

  // Occupancy seen only by the checks below
  logic unused_counts;
  assign unused_counts = ^{ej_count, crq_count, worder_count, wfifo_full, awq_count};

`ifndef SYNTHESIS
  a_ej_request_vc :
  assert property (@(posedge clk) disable iff (!rst_n) ej_ctl.valid |-> !ej_ctl.vc[1]);
  a_one_ar_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {crq_go, crit_read_go && crit_direct, bulk_read_go}
  ));
  a_ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
    ar
  ));
  a_aw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=> aw_valid && $stable(
    aw
  ));
  a_w_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
    {w_data, w_strb, w_last}
  ));
  a_ar_no_lock :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> !ar.lock);
  a_aw_no_lock :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> !aw.lock);
  a_w_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n) w_pending_q <= 2 && crit_w_pending_q <= 1);
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_pending_q != '0);
  a_worder_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc_valid |-> !worder_full);
  a_crq_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(crq_count) <= Cfg.CritReadQueue);
  // Critical reads reach AR in arrival order, so one goes past the queue only while it is empty
  a_crit_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) crit_read_go && crit_direct |-> !crq_valid);
  a_crit_write_awq_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_go[Crit] |-> !awq_full[Crit] || awq_pop[Crit]);
  a_all_doomed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    ep_in_reset
  ) |-> doomed_q == awq_count);
  a_no_aw_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> !ep_in_reset);
  a_one_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ej_pop));
  a_owed_buffer_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_owed_q |-> !front_valid[Bulk]);
  a_bulk_head_fits :
  assert property (@(posedge clk) disable iff (!rst_n) is_write[Bulk] |-> stage_fits[Bulk]);
`endif

endmodule

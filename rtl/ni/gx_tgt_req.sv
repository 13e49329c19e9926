// Request side of the target interface
//
// Each request VC has an ejection buffer whose front is decoded in place, and
// one flit a cycle is dispatched, critical first. A read head that finds its
// VC's buffer empty is decoded straight off the ejection link and can go into
// the AR output buffer in the cycle it arrives. Otherwise a read goes from the
// buffer front into the AR output buffer, or for a critical read into the
// critical read queue, which keeps critical reads in arrival order. Write
// heads and their data go to the write side, which stages them and drives AW
// and W.
module gx_tgt_req
  import gx_pkg::*;
  import gx_conv_pkg::*;
  import gx_tgt_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter gx_ep_width_e PortWidth = EpWidth128,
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
  // port in reset, and the cycle in which it is lost, from the converter
  input  logic                                                           ep_in_reset,
  input  logic                                                           port_lost,
  // return-ID tables, [class] with 0 for bulk
  output logic                   [                1:0][ SourceWidth-1:0] lookup_source,
  output logic                   [                1:0][LocalIdWidth-1:0] lookup_id,
  input  logic                   [                1:0]                   rd_lookup_ok,
  input  logic                   [                1:0][  EntryWidth-1:0] rd_lookup_entry,
  input  logic                   [                1:0]                   wr_lookup_ok,
  input  logic                   [                1:0][  EntryWidth-1:0] wr_lookup_entry,
  output logic                   [    SourceWidth-1:0]                   link_source,
  output logic                   [   LocalIdWidth-1:0]                   link_id,
  input  logic                   [                1:0]                   rd_link_ok,
  input  logic                   [                1:0][  EntryWidth-1:0] rd_link_entry,
  output logic                   [                1:0]                   rd_table_alloc,
  output logic                   [                1:0]                   rd_table_alloc_link,
  output logic                   [                1:0]                   wr_table_alloc,
  output logic                   [                1:0]                   wr_table_last,
  // reads loaded into the AR buffer, a cycle later
  output logic                                                           rd_alloc_valid,
  output logic                                                           rd_alloc_crit,
  output logic                   [     EntryWidth-1:0]                   rd_alloc_entry,
  output gx_head_t                                                       rd_alloc_head,
  input  logic                   [                1:0][   RoomWidth-1:0] rd_room,
  // writes loaded into the AW buffer or dropped
  output logic                                                           wr_alloc_valid,
  output logic                                                           wr_alloc_crit,
  output logic                                                           wr_alloc_drop,
  output logic                   [     EntryWidth-1:0]                   wr_alloc_entry,
  output gx_head_t                                                       wr_alloc_head,
  input  logic                   [                1:0]                   wr_tracker_free,
  input  logic                   [                1:0]                   wr_drop_free,
  // AXI AR, AW and W
  output gx_axi_pkg::gx_axi_ax_t                                         ar,
  output logic                                                           ar_valid,
  input  logic                                                           ar_ready,
  input  logic                                                           ar_room,
  // the AR loaded in the last cycle, in network beats
  output logic                                                           ar_loaded,
  output gx_axi_pkg::gx_axi_ax_t                                         ar_loaded_ax,
  output gx_axi_pkg::gx_axi_ax_t                                         aw,
  output logic                                                           aw_valid,
  input  logic                                                           aw_ready,
  input  logic                                                           aw_room,
  output logic                                                           aw_loaded,
  output gx_axi_pkg::gx_axi_ax_t                                         aw_loaded_ax,
  output logic                                                           w_owed,
  output logic                   [  Cfg.FlitWidth-1:0]                   w_data,
  output logic                   [Cfg.FlitWidth/8-1:0]                   w_strb,
  output logic                                                           w_last,
  output logic                                                           w_valid,
  input  logic                                                           w_ready
);

  localparam int unsigned Entries = Cfg.RetIdShare;
  localparam int unsigned Bulk = 0;
  localparam int unsigned Crit = 1;
  localparam int unsigned BeatsWidth = $clog2(MaxPacketBeats + 1);
  localparam int unsigned ArDepth = 2;
  localparam int unsigned FlitLog = $clog2(Cfg.FlitWidth / 8);
  localparam int unsigned PortLog = port_bytes_log(PortWidth);

  if (Cfg.CritReadQueue < Cfg.RetIdShare) begin : g_crq_check
    $error("CritReadQueue %0d is below RetIdShare %0d", Cfg.CritReadQueue, Cfg.RetIdShare);
  end

  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [RoomWidth-1:0] room_t;

  typedef struct packed {
    logic                    head;
    logic                    tail;
    logic [PayloadWidth-1:0] payload;
  } flit_t;

  // Ejection buffers, [class]
  gx_head_t                                  link_head;
  logic     [1:0]                            link_here;
  logic     [1:0]                            bypass;
  logic     [1:0]                            ej_push;
  logic     [1:0]                            ej_pop;
  flit_t    [1:0]                            front;
  logic     [1:0]                            front_valid;
  gx_head_t [1:0]                            front_head;
  logic     [1:0]                            ej_full;
  logic     [1:0][$clog2(Cfg.VcDepth+1)-1:0] ej_count;
  logic     [1:0][$clog2(Cfg.VcDepth+1)-1:0] ej_next;

  assign link_head = gx_head_t'(ej_payload[HeadWidth-1:0]);

  for (genvar cls = 0; cls < 2; cls++) begin : g_ej
    localparam gx_vc_t Vc = (cls == Crit) ? VcReqCrit : VcReqBulk;

    // Whatever is on the link is stored into the buffer's free place in every
    // cycle, and only a flit of this VC that does not go straight to AR is
    // counted. The link's control and the bypass then reach the count alone.
    assign link_here[cls] = ej_ctl.valid && ej_ctl.vc == Vc;
    assign ej_push[cls]   = link_here[cls] && !bypass[cls];

    // The front is a register, so that its decode starts at the clock edge
    gx_head_buf #(
      .Depth(Cfg.VcDepth),
      .Width($bits(flit_t))
    ) u_ej (
      .clk       (clk),
      .rst_n     (rst_n),
      .store     (1'b1),
      .store_data({ej_ctl.head, ej_ctl.tail, ej_payload}),
      .load      (ej_push[cls]),
      .pop       (ej_pop[cls]),
      .valid     (front_valid[cls]),
      .head      (front[cls]),
      .count     (ej_count[cls]),
      .count_next(ej_next[cls])
    );

    assign ej_full[cls]       = 32'(ej_count[cls]) == Cfg.VcDepth;

    assign front_head[cls]    = gx_head_t'(front[cls].payload[HeadWidth-1:0]);
    assign lookup_source[cls] = {front_head[cls].src_x, front_head[cls].src_y};
    assign lookup_id[cls]     = front_head[cls].local_id;
  end

  // The read tables look up the link head beside the buffer fronts, so that
  // no decision on a front waits for the link
  assign link_source = {link_head.src_x, link_head.src_y};
  assign link_id     = link_head.local_id;

  // Front and link decode, [class]
  beats_t          [1:0] data_left_q;
  logic            [1:0] is_data;
  logic            [1:0] is_read;
  logic            [1:0] is_write;
  logic            [1:0] link_read;
  logic            [1:0] read_fits;
  logic            [1:0] link_fits;
  room_t           [1:0] room;

  // A read loaded in the last cycle is taken up by the response side in this
  // one, so its beats are not yet out of the room it reports
  logic                  alloc_valid_q;
  logic                  alloc_crit_q;
  gx_tgt_request_t       alloc_request_q;
  beats_t                alloc_beats;

  assign alloc_beats = beats_t'(alloc_request_q.beats_m1) + 1'b1;

  for (genvar cls = 0; cls < 2; cls++) begin : g_decode
    assign is_data[cls] = front_valid[cls] && data_left_q[cls] != '0;
    assign is_read[cls] = front_valid[cls] && data_left_q[cls] == '0 &&
        front_head[cls].msg == MsgReadReq;
    assign is_write[cls] = front_valid[cls] && data_left_q[cls] == '0 &&
        front_head[cls].msg == MsgWriteReq;
    assign link_read[cls] = !front_valid[cls] && link_here[cls] && ej_ctl.head &&
        link_head.msg == MsgReadReq;
    assign room[cls] = rd_room[cls] -
        ((alloc_valid_q && alloc_crit_q == cls[0]) ? RoomWidth'(alloc_beats) : '0);
    assign read_fits[cls] = RoomWidth'(front_head[cls].beats_m1) < room[cls];
    assign link_fits[cls] = RoomWidth'(link_head.beats_m1) < room[cls];
  end

  // Critical read queue
  logic                                              crq_push;
  logic                                              crq_pop;
  gx_tgt_request_t                                   crq_front;
  logic                                              crq_valid;
  logic                                              crq_full;
  logic            [$clog2(Cfg.CritReadQueue+1)-1:0] crq_count;

  gx_tgt_queue #(
    .Depth(Cfg.CritReadQueue),
    .Width($bits(gx_tgt_request_t))
  ) u_crit_reads (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (crq_push),
    .push_data(gx_tgt_request(front_head[Crit], gx_tgt_entry_t'(rd_lookup_entry[Crit]))),
    .pop      (crq_pop),
    .front    (crq_front),
    .valid    (crq_valid),
    .full     (crq_full),
    .count    (crq_count)
  );

  // AR buffer places. A bulk read loads only into an empty buffer, so a
  // critical read that comes later waits behind one presented bulk read at most.
  logic [$clog2(ArDepth+1)-1:0] ar_count;
  logic [$clog2(ArDepth+1)-1:0] ar_next;
  logic [                  1:0] ar_take;

  assign ar_take[Crit] = ar_room && 32'(ar_count) < ArDepth;
  assign ar_take[Bulk] = ar_room && ar_count == '0;

  // Read decisions. The pops of the buffers depend on the fronts and on the
  // control bits of the link, and the lookup and room of a read head on the
  // link reach only the counts. A read off the link needs the port out of
  // reset, and a critical one also an empty critical read queue, like any
  // critical read that goes to AR directly.
  logic port_open;
  logic crq_empty;
  logic crq_fits;
  logic crq_go;
  logic crit_front;
  logic crit_link_head;
  logic crit_link;
  logic crit_direct;
  logic crit_read_go;
  logic bulk_front;
  logic bulk_link;
  logic bulk_read_go;

  assign port_open = !ep_in_reset;
  assign crq_empty = crq_count == '0;
  assign crq_fits = RoomWidth'(beats_t'(crq_front.beats_m1) + 1'b1) <= room[Crit];
  assign crq_go = crq_valid && ar_take[Crit] && crq_fits;
  assign crit_front = crq_empty && ar_take[Crit] && read_fits[Crit] && rd_lookup_ok[Crit] &&
      is_read[Crit];
  assign crit_link_head = link_read[Crit] && crq_empty && port_open;
  assign crit_link = crit_link_head && ar_take[Crit] && link_fits[Crit] && rd_link_ok[Crit];
  assign crit_direct = crit_front || crit_link;
  assign crq_push = is_read[Crit] && rd_lookup_ok[Crit] && !crit_front && !crq_full;
  assign crq_pop = crq_go;
  assign crit_read_go = crit_direct || crq_push;

  // Dispatch from the fronts, one flit a cycle and critical first. A read
  // head on the link can go to AR beside it.
  logic [1:0] write_go;
  logic [1:0] data_go;
  logic [1:0] data_tail;
  logic [1:0] stage_fits;
  logic [1:0] awq_full;
  logic       crit_front_go;

  for (genvar cls = 0; cls < 2; cls++) begin : g_go
    assign write_go[cls] = is_write[cls] && wr_lookup_ok[cls] && stage_fits[cls] &&
        (cls == Crit || (!awq_full[cls] && !crit_front_go));
    assign data_go[cls] = is_data[cls] && (cls == Crit || !crit_front_go);
    assign data_tail[cls] = data_go[cls] && data_left_q[cls] == beats_t'(1);
  end

  // A bulk read at the front waits in a cycle in which a critical read head
  // on the link may go to AR. We hold it on the head's control bits alone and
  // not on its lookup, so the pop does not wait for the link's compare, and a
  // head that then cannot go costs the bulk read a cycle.
  assign crit_front_go = crit_front || crq_push || write_go[Crit] || data_go[Crit];
  assign bulk_front = !crit_front_go && !crq_go && !crit_link_head && ar_take[Bulk] &&
      read_fits[Bulk] && rd_lookup_ok[Bulk] && is_read[Bulk];
  assign bulk_link = !crit_front_go && !crq_go && ar_take[Bulk] && link_fits[Bulk] &&
      rd_link_ok[Bulk] && link_read[Bulk] && port_open;
  assign bulk_read_go = bulk_front || bulk_link;

  assign bypass = {crit_link, bulk_link};
  assign ej_pop[Crit] = crit_front_go;
  assign ej_pop[Bulk] = bulk_front || write_go[Bulk] || data_go[Bulk];

  // A table dispatches its link head exactly when the front of its VC is empty
  assign rd_table_alloc = {crit_read_go, bulk_read_go};
  assign rd_table_alloc_link = ~front_valid;
  assign wr_table_alloc = write_go;
  assign wr_table_last = {front_head[Crit].split_last, front_head[Bulk].split_last};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_left_q <= '0;
    end else begin
      for (int cls = 0; cls < 2; cls++) begin
        if (write_go[cls]) data_left_q[cls] <= beats_t'(front_head[cls].beats_m1) + 1'b1;
        else if (data_go[cls]) data_left_q[cls] <= data_left_q[cls] - 1'b1;
      end
    end
  end

  // AR buffer. The candidate is picked from the queue, the fronts and the
  // link's VC without the link head's lookup and room, and stored whenever the
  // buffer has a place. Those late terms then reach only its count.
  localparam int unsigned AxWidth = $bits(gx_axi_pkg::gx_axi_ax_t);

  logic                   ar_load;
  logic                   link_crit;
  logic                   from_front;
  logic                   ar_candidate_crit;
  gx_tgt_request_t        front_candidate;
  gx_tgt_request_t        link_candidate;
  gx_tgt_request_t        link_crit_request;
  gx_tgt_request_t        link_bulk_request;
  gx_tgt_request_t        ar_candidate;
  gx_axi_pkg::gx_axi_ax_t front_ax;
  gx_axi_pkg::gx_axi_ax_t link_crit_ax;
  gx_axi_pkg::gx_axi_ax_t link_bulk_ax;
  gx_axi_pkg::gx_axi_ax_t ar_store_ax;

  assign ar_load = crq_go || crit_direct || bulk_read_go;
  assign link_crit = ej_ctl.vc == VcReqCrit;
  assign from_front = crq_go || crit_front || bulk_front;
  assign ar_candidate_crit = from_front ? (crq_go || crit_front) : link_crit;

  always_comb begin
    if (crq_go) front_candidate = crq_front;
    else if (crit_front)
      front_candidate = gx_tgt_request(front_head[Crit], gx_tgt_entry_t'(rd_lookup_entry[Crit]));
    else front_candidate = gx_tgt_request(front_head[Bulk], gx_tgt_entry_t'(rd_lookup_entry[Bulk]));
  end

  assign link_candidate = gx_tgt_request(
      link_head,
      link_crit ? gx_tgt_entry_t'(rd_link_entry[Crit]) : gx_tgt_entry_t'(rd_link_entry[Bulk])
  );
  assign ar_candidate = from_front ? front_candidate : link_candidate;
  assign front_ax = gx_tgt_ax(front_candidate, crq_go || crit_front, Entries, PortLog, FlitLog);
  assign link_crit_request = gx_tgt_request(link_head, gx_tgt_entry_t'(rd_link_entry[Crit]));
  assign link_bulk_request = gx_tgt_request(link_head, gx_tgt_entry_t'(rd_link_entry[Bulk]));
  assign link_crit_ax = gx_tgt_ax(link_crit_request, 1'b1, Entries, PortLog, FlitLog);
  assign link_bulk_ax = gx_tgt_ax(link_bulk_request, 1'b0, Entries, PortLog, FlitLog);

  // One level of AND-OR with early selects, so that the link head's entry
  // reaches the buffer through a single gate
  assign ar_store_ax = ({AxWidth{from_front}} & front_ax) |
      ({AxWidth{!from_front && link_crit}} & link_crit_ax) |
      ({AxWidth{!from_front && !link_crit}} & link_bulk_ax);

  gx_head_buf #(
    .Depth(ArDepth),
    .Width(AxWidth)
  ) u_ar (
    .clk       (clk),
    .rst_n     (rst_n),
    .store     (ar_take[Crit]),
    .store_data(ar_store_ax),
    .load      (ar_load),
    .pop       (ar_valid && ar_ready),
    .flush     (port_lost),
    .valid     (ar_valid),
    .head      (ar),
    .count     (ar_count),
    .count_next(ar_next)
  );

  // The response side takes the read up from a register, whose fields count
  // only with the valid bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
      alloc_crit_q  <= 1'b0;
    end else begin
      alloc_valid_q <= ar_load;
      alloc_crit_q  <= ar_candidate_crit;
    end
  end

  always_ff @(posedge clk) begin
    alloc_request_q <= ar_candidate;
  end

  assign rd_alloc_valid = alloc_valid_q;
  assign rd_alloc_crit  = alloc_crit_q;
  assign ar_loaded      = alloc_valid_q;
  assign ar_loaded_ax   = gx_tgt_ax(alloc_request_q, alloc_crit_q, Entries, FlitLog, FlitLog);
  assign rd_alloc_entry = entry_t'(alloc_request_q.entry);
  assign rd_alloc_head  = gx_tgt_head(alloc_request_q, MsgReadReq);

  // Write side
  logic bulk_room_next;

  gx_tgt_wr #(
    .Cfg      (Cfg),
    .PortWidth(PortWidth)
  ) u_wr (
    .clk            (clk),
    .rst_n          (rst_n),
    .ep_in_reset    (ep_in_reset),
    .port_lost      (port_lost),
    .write_go       (write_go),
    .write_head     (front_head),
    .write_entry    (wr_lookup_entry),
    .data_go        (data_go),
    .data_tail      (data_tail),
    .data_payload   (front[data_go[Crit]].payload),
    .stage_fits     (stage_fits),
    .awq_full       (awq_full),
    .bulk_room_next (bulk_room_next),
    .wr_alloc_valid (wr_alloc_valid),
    .wr_alloc_crit  (wr_alloc_crit),
    .wr_alloc_drop  (wr_alloc_drop),
    .wr_alloc_entry (wr_alloc_entry),
    .wr_alloc_head  (wr_alloc_head),
    .wr_tracker_free(wr_tracker_free),
    .wr_drop_free   (wr_drop_free),
    .aw             (aw),
    .aw_valid       (aw_valid),
    .aw_ready       (aw_ready),
    .aw_room        (aw_room),
    .aw_loaded      (aw_loaded),
    .aw_loaded_ax   (aw_loaded_ax),
    .w_owed         (w_owed),
    .w_data         (w_data),
    .w_strb         (w_strb),
    .w_last         (w_last),
    .w_valid        (w_valid),
    .w_ready        (w_ready)
  );

  // Credits, one per flit that leaves a buffer or passes it, from a register.
  // We keep back the credit of a bulk tail while the bulk write staging has no
  // room for a whole packet, so the router grants the next bulk head only once
  // its packet can stream in. Otherwise that head waits in the ejection buffer
  // with its packet stalled across the mesh.
  logic       bulk_pop;
  logic       bulk_tail;
  logic       bulk_pop_q;
  logic       bulk_tail_q;
  logic       bulk_room_q;
  logic       bulk_owed_q;
  logic       bulk_owed_next;
  logic [1:0] credit_q;

  assign bulk_pop  = ej_pop[Bulk] || bypass[Bulk];
  assign bulk_tail = bypass[Bulk] || (ej_pop[Bulk] && front[Bulk].tail);

  always_comb begin
    bulk_owed_next = bulk_owed_q;
    if (bulk_pop_q && bulk_tail_q && !bulk_room_q) bulk_owed_next = 1'b1;
    else if (bulk_room_q) bulk_owed_next = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_pop_q  <= 1'b0;
      bulk_tail_q <= 1'b0;
      bulk_room_q <= 1'b1;
      bulk_owed_q <= 1'b0;
      credit_q    <= '0;
    end else begin
      bulk_pop_q <= bulk_pop;
      bulk_tail_q <= bulk_tail;
      bulk_room_q <= bulk_room_next;
      bulk_owed_q <= bulk_owed_next;
      credit_q[Crit] <= ej_pop[Crit] || bypass[Crit];
      credit_q[Bulk] <= (bulk_pop && (!bulk_tail || bulk_room_next)) ||
          (bulk_owed_next && bulk_room_next);
    end
  end

  always_comb begin
    ej_credit            = '0;
    ej_credit[VcReqCrit] = credit_q[Crit];
    ej_credit[VcReqBulk] = credit_q[Bulk];
  end

  // Occupancy seen only by the checks below
  logic unused_counts;
  assign unused_counts = ^{ej_count, crq_count, ej_next, ar_next};

`ifndef SYNTHESIS
  for (genvar cls = 0; cls < 2; cls++) begin : g_check
    a_data_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_go[cls] |-> !front[cls].head && front[cls].tail == (data_left_q[cls] == beats_t'(1)));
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
    assert property (@(posedge clk) disable iff (!rst_n)
        ej_push[cls] |-> !ej_full[cls] || ej_pop[cls]);
    // Order within a VC: the link passes the buffer only while it is empty
    a_bypass_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        bypass[cls] |-> !front_valid[cls] && link_read[cls] && ej_ctl.tail && port_open);
    // The room seen by a decision never goes below zero
    a_room_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid_q && alloc_crit_q == cls[0] |-> RoomWidth'(alloc_beats) <= rd_room[cls]);
  end

  // The link shows us the reorder buffer's responses too
  a_ej_response_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_ctl.valid && ej_ctl.vc[1] |-> ej_push == '0 && bypass == '0);
  a_ej_response_not_credited :
  assert property (@(posedge clk) disable iff (!rst_n) ej_credit[VcRespBulk:VcRespCrit] == '0);
  a_one_ar_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {crq_go, crit_front, crit_link, bulk_front, bulk_link}
  ));
  a_ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  a_ar_no_lock :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> !ar.lock);
  a_crq_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(crq_count) <= Cfg.CritReadQueue);
  // Critical reads reach AR in arrival order, so one goes past the queue only while it is empty
  a_crit_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) crit_direct |-> crq_empty);
  // A bulk read never waits unpresented in the AR buffer
  a_bulk_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_read_go |-> ar_count == '0);
  a_one_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ej_pop));
  // Critical first at AR: a bulk read never goes while a critical read off the link does
  a_bulk_after_link_crit :
  assert property (@(posedge clk) disable iff (!rst_n) crit_link_head |-> !bulk_read_go);

  // The candidate picked early is the read that the full decision loads
  gx_tgt_request_t ar_decided;

  always_comb begin
    if (crq_go) ar_decided = crq_front;
    else if (crit_front)
      ar_decided = gx_tgt_request(front_head[Crit], gx_tgt_entry_t'(rd_lookup_entry[Crit]));
    else if (crit_link)
      ar_decided = gx_tgt_request(link_head, gx_tgt_entry_t'(rd_link_entry[Crit]));
    else if (bulk_front)
      ar_decided = gx_tgt_request(front_head[Bulk], gx_tgt_entry_t'(rd_lookup_entry[Bulk]));
    else ar_decided = gx_tgt_request(link_head, gx_tgt_entry_t'(rd_link_entry[Bulk]));
  end

  a_candidate_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load |-> ar_candidate == ar_decided && ar_candidate_crit == (crq_go || crit_direct));
  a_candidate_stored :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> ar_take[Crit]);
  // The read recorded a cycle after its load is the one stored
  if (PortLog == FlitLog) begin : g_loaded_check
    a_loaded_is_stored :
    assert property (@(posedge clk) disable iff (!rst_n) ar_loaded |-> ar_loaded_ax == $past(ar_store_ax));
  end
  a_owed_buffer_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_owed_q |-> !front_valid[Bulk]);
  a_bulk_head_fits :
  assert property (@(posedge clk) disable iff (!rst_n) is_write[Bulk] |-> stage_fits[Bulk]);
`endif

endmodule

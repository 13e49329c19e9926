// Reorder buffer of the initiator network interface
//
// Read packets reserve a tag and data slots here before they are issued, and
// their response beats are stored per tag until the R channel returns them in
// per-ID order. A grant is registered and enters the tag lists and attributes
// in the next cycle, and the counts of gx_rob_room decide the room. Write
// bursts take a write tag and their responses leave on B in per-ID order.
// Response flits are registered on arrival and never stalled.
module gx_rob
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned BeatsWidth = 10,
  localparam int unsigned AxiIdWidth = Cfg.AxiIdWidth
) (
  input  logic                                             clk,
  input  logic                                             rst_n,
  // AXI ID of every local ID, per direction
  input  logic         [   Cfg.NumIds-1:0][AxiIdWidth-1:0] r_id_table,
  input  logic         [   Cfg.NumIds-1:0][AxiIdWidth-1:0] b_id_table,
  // read reservations
  input  logic                                             rd_req_valid,
  output logic                                             rd_req_ready,
  input  logic         [ LocalIdWidth-1:0]                 rd_req_id,
  input  logic                                             rd_req_crit,
  input  logic                                             rd_req_first,
  input  logic                                             rd_req_last,
  input  logic                                             rd_req_decerr,
  input  logic         [   BeatsWidth-1:0]                 rd_req_beats_m1,
  output logic         [     TagWidth-1:0]                 rd_req_tag,
  // first packets that the initiator grants itself on rd_room
  output logic                                             rd_room,
  input  logic                                             rd_fast_valid,
  input  logic                                             rd_fast_crit,
  input  logic         [ LocalIdWidth-1:0]                 rd_fast_id,
  input  logic                                             rd_fast_last,
  input  logic         [   BeatsWidth-1:0]                 rd_fast_beats_m1,
  input  logic                                             rd_grant_possible,
  // write tags
  input  logic                                             wr_req_valid,
  output logic                                             wr_req_ready,
  input  logic         [ LocalIdWidth-1:0]                 wr_req_id,
  input  logic                                             wr_req_crit,
  input  logic                                             wr_req_decerr,
  output logic         [     TagWidth-1:0]                 wr_req_tag,
  // response flits from the ejection port
  input  gx_flit_ctl_t                                     rsp_ctl,
  input  logic         [ PayloadWidth-1:0]                 rsp_payload,
  output logic         [       NumVcs-1:0]                 rsp_credit,
  // AXI R
  output logic                                             r_valid,
  input  logic                                             r_ready,
  output logic         [ LocalIdWidth-1:0]                 r_id,
  output logic         [   AxiIdWidth-1:0]                 r_axi_id,
  output logic         [Cfg.FlitWidth-1:0]                 r_data,
  output logic         [              1:0]                 r_resp,
  output logic                                             r_last,
  // AXI B
  output logic                                             b_valid,
  input  logic                                             b_ready,
  output logic         [ LocalIdWidth-1:0]                 b_id,
  output logic         [   AxiIdWidth-1:0]                 b_axi_id,
  output logic         [              1:0]                 b_resp
);

  localparam int unsigned NumSlots = Cfg.RobSlots;
  localparam int unsigned NumTags = Cfg.ReadTags;
  localparam int unsigned SlotFloor = MaxPacketBeats;
  localparam int unsigned CritSlots = (NumSlots / 4 > SlotFloor) ? NumSlots / 4 : SlotFloor;
  localparam int unsigned CritTags = NumTags / 8;
  localparam int unsigned TagIndexWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam int unsigned SlotCountWidth = $clog2(NumSlots + 1);
  localparam int unsigned TagCountWidth = $clog2(NumTags + 1);
  localparam int unsigned AccWidth = SlotCountWidth + 3;
  localparam int unsigned PacketBeatsWidth = $clog2(MaxPacketBeats);
  localparam int unsigned DataWidth = Cfg.FlitWidth + 2;
  localparam int unsigned NumClasses = 2;

  typedef logic [TagIndexWidth-1:0] tag_t;
  typedef logic [TagCountWidth-1:0] tag_count_t;
  typedef logic signed [AccWidth-1:0] acc_t;



  // Build checks
  if (Cfg.NumIds != (1 << LocalIdWidth)) begin : g_ids_check
    $error("NumIds %0d must equal 2**LocalIdWidth", Cfg.NumIds);
  end
  if (NumTags > (1 << TagWidth) || Cfg.WriteTags > (1 << TagWidth)) begin : g_tags_check
    $error("ReadTags and WriteTags must fit the %0d-bit tag field", TagWidth);
  end
  if (NumSlots < CritSlots + SlotFloor) begin : g_slots_check
    $error("RobSlots %0d leaves no bulk burst room beside %0d critical slots", NumSlots, CritSlots);
  end
  if (NumTags < CritTags + 2) begin : g_crit_tags_check
    $error("ReadTags %0d is too small for a critical share of %0d", NumTags, CritTags);
  end

  logic                                               run_q;

  // Read tag lists and attributes
  logic                                               rd_grant;
  tag_t                                               rd_alloc_tag;
  tag_count_t                                         rd_tags_free;
  logic         [     NumTags-1:0]                    tag_busy;
  logic         [     NumTags-1:0]                    tag_head;
  logic         [     NumTags-1:0]                    tag_has_next;
  logic         [     NumTags-1:0][TagIndexWidth-1:0] tag_next;
  logic         [     NumTags-1:0][ LocalIdWidth-1:0] tag_id;
  logic         [     NumTags-1:0]                    tag_crit_q;
  logic         [     NumTags-1:0]                    tag_decerr_q;
  logic         [     NumTags-1:0]                    tag_last_q;
  logic         [     NumTags-1:0]                    tag_open_q;
  logic         [     NumTags-1:0][   BeatsWidth-1:0] tag_beats_m1_q;
  logic         [     NumTags-1:0]                    tag_has_beat;

  // Reader
  logic                                               issue_valid;
  logic                                               issue_decerr;
  tag_t                                               issue_tag;
  logic                                               finish_valid;
  logic                                               store_rd_valid;
  logic         [   DataWidth-1:0]                    store_rd_data;

  // Registered grant
  logic                                               grant_id_crit;
  logic         [LocalIdWidth-1:0]                    grant_id;
  logic                                               grant_first;
  logic                                               grant_last;
  logic                                               grant_decerr;
  logic         [  BeatsWidth-1:0]                    grant_beats_m1;
  logic                                               grant_multi;
  logic         [  NumClasses-1:0]                    grant_close;
  logic                                               issue_open;
  logic                                               pend_q;
  logic                                               pend_class_q;
  logic                                               pend_multi_q;
  logic                                               pend_last_q;
  logic                                               pend_decerr_q;
  logic         [LocalIdWidth-1:0]                    pend_id_q;
  logic         [  BeatsWidth-1:0]                    pend_beats_m1_q;
  tag_t                                               pend_tag_q;
  tag_t                                               next_alloc_tag;

  // Counts
  acc_t                                               slots_free;
  acc_t                                               tags_free;
  logic         [  NumClasses-1:0]                    open_now;

  // Response intake
  gx_flit_ctl_t                                       in_ctl_q;
  logic         [PayloadWidth-1:0]                    in_payload_q;
  gx_head_t                                           in_head;
  logic                                               in_valid;
  logic                                               in_vc_bulk;
  logic         [  NumClasses-1:0][     TagWidth-1:0] packet_tag_q;
  logic                                               beat_valid;
  tag_t                                               beat_tag;
  logic                                               wresp_valid;

  // Ready outputs stay low in reset and in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // Grant of either port. A fast grant is a first packet of either class
  // whose room the initiator saw in rd_room, which is the room of a bulk one.
  // The fields are picked by rd_req_valid, which is early, and not by the late
  // rd_fast_valid.
  assign rd_grant = (rd_req_valid && rd_req_ready) || rd_fast_valid;
  assign grant_id_crit = rd_req_valid ? rd_req_crit : rd_fast_crit;
  assign grant_id = rd_req_valid ? rd_req_id : rd_fast_id;
  assign grant_first = !rd_req_valid || rd_req_first;
  assign grant_last = rd_req_valid ? rd_req_last : rd_fast_last;
  assign grant_decerr = rd_req_valid && rd_req_decerr;
  assign grant_beats_m1 = rd_req_valid ? rd_req_beats_m1 : rd_fast_beats_m1;
  assign grant_multi = !grant_decerr && !(grant_first && grant_last);

  // The registered grant takes the front of the free tag FIFO, so a grant in
  // this cycle gets the entry behind it
  assign rd_req_tag = TagWidth'(pend_q ? next_alloc_tag : rd_alloc_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q          <= 1'b0;
      pend_class_q    <= 1'b0;
      pend_multi_q    <= 1'b0;
      pend_last_q     <= 1'b0;
      pend_decerr_q   <= 1'b0;
      pend_id_q       <= '0;
      pend_beats_m1_q <= '0;
      pend_tag_q      <= '0;
    end else begin
      pend_q          <= rd_grant;
      pend_class_q    <= grant_id_crit;
      pend_multi_q    <= grant_multi;
      pend_last_q     <= grant_last;
      pend_decerr_q   <= grant_decerr;
      pend_id_q       <= grant_id;
      pend_beats_m1_q <= grant_beats_m1;
      pend_tag_q      <= tag_t'(rd_req_tag);
    end
  end

  gx_rob_tags #(
    .NumTags(NumTags),
    .NumIds (Cfg.NumIds)
  ) u_tags (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (pend_q),
    .alloc_id     (pend_id_q),
    .alloc_tag    (rd_alloc_tag),
    .next_tag     (next_alloc_tag),
    .free_count   (rd_tags_free),
    .unlink_valid (finish_valid),
    .unlink_tag   (issue_tag),
    .release_valid(finish_valid),
    .release_tag  (issue_tag),
    .tag_busy     (tag_busy),
    .tag_head     (tag_head),
    .tag_has_next (tag_has_next),
    .tag_next     (tag_next),
    .tag_id       (tag_id)
  );

  // The tag lists and attributes take a grant a cycle later, from the
  // registered grant. A packet of a burst whose closing grant is registered
  // already counts as closed.
  for (genvar c = 0; c < NumClasses; c++) begin : g_close
    assign grant_close[c] = pend_q && pend_multi_q && pend_class_q == c[0] && pend_last_q;
  end

  assign issue_open = tag_open_q[issue_tag] && !grant_close[tag_crit_q[issue_tag]];

  // Slot and tag counts
  gx_rob_room #(
    .Cfg(Cfg)
  ) u_room (
    .clk              (clk),
    .rst_n            (rst_n),
    .run              (run_q),
    .rd_req_ready     (rd_req_ready),
    .rd_req_crit      (rd_req_crit),
    .rd_req_first     (rd_req_first),
    .rd_req_last      (rd_req_last),
    .rd_req_decerr    (rd_req_decerr),
    .rd_req_index     (rd_req_beats_m1[PacketBeatsWidth-1:0]),
    .rd_room          (rd_room),
    .rd_grant_possible(rd_grant_possible),
    .take_valid       (rd_grant),
    .take_crit        (grant_id_crit),
    .take_first       (grant_first),
    .take_last        (grant_last),
    .take_decerr      (grant_decerr),
    .take_beats_m1    (grant_beats_m1),
    .grant_close      (grant_close),
    .issue_valid      (issue_valid),
    .issue_decerr     (issue_decerr),
    .finish_valid     (finish_valid),
    .issue_open       (issue_open),
    .issue_class      (tag_crit_q[issue_tag]),
    .slots_free       (slots_free),
    .tags_free        (tags_free),
    .burst_open       (open_now)
  );

  // Tag attributes. Closing a burst clears the open bit of its earlier packets.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_crit_q     <= '0;
      tag_decerr_q   <= '0;
      tag_last_q     <= '0;
      tag_open_q     <= '0;
      tag_beats_m1_q <= '0;
    end else begin
      for (int tag = 0; tag < NumTags; tag++) begin
        if (grant_close[tag_crit_q[tag]]) tag_open_q[tag] <= 1'b0;
      end
      if (pend_q) begin
        tag_crit_q[pend_tag_q]     <= pend_class_q;
        tag_decerr_q[pend_tag_q]   <= pend_decerr_q;
        tag_last_q[pend_tag_q]     <= pend_last_q;
        tag_open_q[pend_tag_q]     <= pend_multi_q && !pend_last_q;
        tag_beats_m1_q[pend_tag_q] <= pend_beats_m1_q;
      end
    end
  end

  // Response intake. Every ejected flit is registered, and only those of
  // VC 2 and 3 count here, because the local link passes the target's
  // requests to us as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_ctl_q <= '0;
    else in_ctl_q <= rsp_ctl;
  end

  always_ff @(posedge clk) begin
    if (rsp_ctl.valid) in_payload_q <= rsp_payload;
  end

  assign in_valid = in_ctl_q.valid && in_ctl_q.vc[1];

  always_comb begin
    rsp_credit = '0;
    rsp_credit[in_ctl_q.vc] = in_valid;
  end

  assign in_head    = gx_head_t'(in_payload_q[HeadWidth-1:0]);
  assign in_vc_bulk = in_ctl_q.vc[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_tag_q <= '0;
    end else if (in_valid && in_ctl_q.head) begin
      packet_tag_q[in_vc_bulk] <= in_head.tag;
    end
  end

  // Head fields and sideband bits that only the network uses
  logic unused_flit_bits;
  assign unused_flit_bits = ^{in_payload_q[PayloadWidth-1:Cfg.FlitWidth+2], in_head};

  assign beat_valid  = in_valid && !in_ctl_q.head;
  assign beat_tag    = tag_t'(packet_tag_q[in_vc_bulk]);
  assign wresp_valid = in_valid && in_ctl_q.head && in_head.msg == MsgWriteResp;

  // Data slots
  gx_rob_store #(
    .Cfg(Cfg)
  ) u_store (
    .clk         (clk),
    .rst_n       (rst_n),
    .wr_valid    (beat_valid),
    .wr_tag      (beat_tag),
    .wr_data     ({in_payload_q[Cfg.FlitWidth+:2], in_payload_q[Cfg.FlitWidth-1:0]}),
    .rd_valid    (store_rd_valid),
    .rd_tag      (issue_tag),
    .rd_data     (store_rd_data),
    .tag_has_beat(tag_has_beat)
  );

  // R channel
  gx_rob_rchan #(
    .Cfg(Cfg)
  ) u_rchan (
    .clk           (clk),
    .rst_n         (rst_n),
    .id_table      (r_id_table),
    .tag_head      (tag_head),
    .tag_has_next  (tag_has_next),
    .tag_next      (tag_next),
    .tag_id        (tag_id),
    .tag_crit      (tag_crit_q),
    .tag_decerr    (tag_decerr_q),
    .tag_last      (tag_last_q),
    .tag_beats_m1  (tag_beats_m1_q),
    .tag_has_beat  (tag_has_beat),
    .alloc_valid   (pend_q),
    .alloc_id      (pend_id_q),
    .alloc_tag     (pend_tag_q),
    .alloc_decerr  (pend_decerr_q),
    .alloc_last    (pend_last_q),
    .alloc_beats_m1(pend_beats_m1_q),
    .issue_valid   (issue_valid),
    .issue_decerr  (issue_decerr),
    .issue_tag     (issue_tag),
    .finish_valid  (finish_valid),
    .store_rd_valid(store_rd_valid),
    .store_rd_data (store_rd_data),
    .r_valid       (r_valid),
    .r_ready       (r_ready),
    .r_id          (r_id),
    .r_axi_id      (r_axi_id),
    .r_data        (r_data),
    .r_resp        (r_resp),
    .r_last        (r_last)
  );

  // Write tags and B channel
  gx_rob_bchan #(
    .Cfg(Cfg)
  ) u_bchan (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (run_q),
    .id_table     (b_id_table),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req_id    (wr_req_id),
    .wr_req_crit  (wr_req_crit),
    .wr_req_decerr(wr_req_decerr),
    .wr_req_tag   (wr_req_tag),
    .resp_valid   (wresp_valid),
    .resp_tag     (in_head.tag),
    .resp_code    (in_head.resp),
    .b_valid      (b_valid),
    .b_ready      (b_ready),
    .b_id         (b_id),
    .b_axi_id     (b_axi_id),
    .b_resp       (b_resp)
  );

`ifndef SYNTHESIS
  typedef logic [NumTags-1:0][BeatsWidth:0] remaining_t;

  remaining_t                                remaining_q;
  logic       [   NumTags-1:0]               model_busy_q;
  logic       [   NumTags-1:0]               model_decerr_q;
  logic       [   NumTags-1:0]               model_open_q;
  logic       [   NumTags-1:0]               model_crit_q;
  logic       [   NumTags-1:0][BeatsWidth:0] arrived_q;
  logic       [   NumTags-1:0]               resp_started_q;
  logic       [Cfg.NumIds-1:0]               id_open_q;

  // Return that the counts take in this cycle
  tag_t                                      issue_tag_q;
  logic                                      model_drain_q;
  logic                                      model_finish_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_tag_q    <= '0;
      model_drain_q  <= 1'b0;
      model_finish_q <= 1'b0;
    end else begin
      issue_tag_q    <= issue_tag;
      model_drain_q  <= issue_valid && !issue_decerr;
      model_finish_q <= finish_valid;
    end
  end

  // Reference counts rebuilt per tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q    <= '0;
      arrived_q      <= '0;
      resp_started_q <= '0;
      id_open_q      <= '0;
    end else begin
      if (model_drain_q) remaining_q[issue_tag_q] <= remaining_q[issue_tag_q] - 1'b1;
      if (beat_valid) arrived_q[beat_tag] <= arrived_q[beat_tag] + 1'b1;
      if (in_valid && in_ctl_q.head && in_head.msg == MsgReadResp) begin
        resp_started_q[tag_t'(in_head.tag)] <= 1'b1;
      end
      if (rd_grant) begin
        remaining_q[tag_t'(rd_req_tag)]    <= grant_decerr ? '0 :
            (BeatsWidth + 1)'(grant_beats_m1[PacketBeatsWidth-1:0]) + 1'b1;
        arrived_q[tag_t'(rd_req_tag)] <= '0;
        resp_started_q[tag_t'(rd_req_tag)] <= 1'b0;
        id_open_q[grant_id] <= !grant_last;
      end
    end
  end

  // Tag state as of the grant, one cycle ahead of the registered tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_busy_q   <= '0;
      model_decerr_q <= '0;
      model_open_q   <= '0;
      model_crit_q   <= '0;
    end else begin
      if (model_finish_q) model_busy_q[issue_tag_q] <= 1'b0;
      if (rd_grant && grant_multi && grant_last) begin
        for (int t = 0; t < NumTags; t++) begin
          if (model_crit_q[t] == grant_id_crit) model_open_q[t] <= 1'b0;
        end
      end
      if (rd_grant) begin
        model_busy_q[tag_t'(rd_req_tag)]   <= 1'b1;
        model_decerr_q[tag_t'(rd_req_tag)] <= grant_decerr;
        model_open_q[tag_t'(rd_req_tag)]   <= grant_multi && !grant_last;
        model_crit_q[tag_t'(rd_req_tag)]   <= grant_id_crit;
      end
    end
  end

  // Arguments carry the sampled values into the assertions
  function automatic int held_slots(logic [NumTags-1:0] busy, logic [NumTags-1:0] decerr,
                                    logic [NumTags-1:0] open, logic [NumTags-1:0] crit,
                                    remaining_t remaining, logic [NumClasses-1:0] class_open);
    int nonopen = 0;
    int open_beats  [NumClasses] = '{0, 0};
    int held;
    for (int t = 0; t < NumTags; t++) begin
      if (busy[t] && !decerr[t]) begin
        if (open[t]) open_beats[crit[t]] += int'(remaining[t]);
        else nonopen += int'(remaining[t]);
      end
    end
    held = nonopen;
    for (int c = 0; c < NumClasses; c++) begin
      if (class_open[c]) held += (open_beats[c] > SlotFloor) ? open_beats[c] : SlotFloor;
    end
    return held;
  endfunction

  function automatic int held_tags(logic [NumTags-1:0] busy, logic [NumTags-1:0] open,
                                   logic [NumTags-1:0] crit, logic [NumClasses-1:0] class_open);
    int nonopen = 0;
    int open_tags[NumClasses] = '{0, 0};
    int held;
    for (int t = 0; t < NumTags; t++) begin
      if (busy[t]) begin
        if (open[t]) open_tags[crit[t]] += 1;
        else nonopen += 1;
      end
    end
    held = nonopen;
    for (int c = 0; c < NumClasses; c++) begin
      if (class_open[c]) held += (open_tags[c] > 1) ? open_tags[c] : 1;
    end
    return held;
  endfunction

  // Requests
  request_fields_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_decerr ? rd_req_first && rd_req_last :
                                        rd_req_beats_m1 < BeatsWidth'(MaxPacketBeats)));

  first_matches_open_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant |-> grant_first == !id_open_q[grant_id]);

  one_open_burst_per_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant && grant_multi |->
      (grant_first ? !open_now[grant_id_crit] : open_now[grant_id_crit]));

  grant_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) pend_q |-> rd_tags_free != '0);

  registered_grant_takes_front :
  assert property (@(posedge clk) disable iff (!rst_n) pend_q |-> pend_tag_q == rd_alloc_tag);

  fast_grant_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fast_valid |-> rd_room && !rd_req_valid);

  fast_grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fast_valid |-> rd_fast_beats_m1 < BeatsWidth'(MaxPacketBeats));

  room_after_possible_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_grant_possible);

  // Counts
  slots_match_reservations :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slots_free) + held_slots(
      model_busy_q, model_decerr_q, model_open_q, model_crit_q, remaining_q, open_now
  ) == NumSlots);

  tags_match_reservations :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tags_free) + held_tags(
      model_busy_q, model_open_q, model_crit_q, open_now
  ) == NumTags);

  model_follows_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pend_q |-> model_busy_q == (tag_busy | (model_finish_q ? NumTags'(1) << issue_tag_q : '0)) &&
      model_open_q == tag_open_q);

  tags_free_within_list :
  assert property (@(posedge clk) disable iff (!rst_n) tags_free <= acc_t'(rd_tags_free));

  // Response flits
  response_credit_own_vcs :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_credit[VcReqBulk:VcReqCrit] == '0 && $onehot0(
    rsp_credit
  ));

  response_message_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ctl_q.head |->
      in_head.msg == MsgReadResp || in_head.msg == MsgWriteResp);

  read_response_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ctl_q.head && in_head.msg == MsgReadResp |->
      32'(in_head.tag) < NumTags && tag_busy[tag_t'(in_head.tag)] &&
      !tag_decerr_q[tag_t'(in_head.tag)] && !resp_started_q[tag_t'(in_head.tag)] &&
      BeatsWidth'(in_head.beats_m1) == tag_beats_m1_q[tag_t'(in_head.tag)] && !in_ctl_q.tail);

  beat_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> tag_busy[beat_tag] && !tag_decerr_q[beat_tag] && resp_started_q[beat_tag] &&
      arrived_q[beat_tag] <= (BeatsWidth + 1)'(tag_beats_m1_q[beat_tag]));

  beat_tail_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> in_ctl_q.tail ==
      (arrived_q[beat_tag] == (BeatsWidth + 1)'(tag_beats_m1_q[beat_tag])));

  write_response_single_flit :
  assert property (@(posedge clk) disable iff (!rst_n) wresp_valid |-> in_ctl_q.tail);
`endif

endmodule

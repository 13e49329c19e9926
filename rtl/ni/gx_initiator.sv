// Initiator network interface, request side
//
// The AXI slave port at the flit width decodes each burst against the region
// table, classifies it, maps its ID to a local ID, splits it into pieces and
// hands the packets to the two injection streams. Reads reserve their response
// room in the reorder buffer before their head leaves, writes are staged whole
// per piece, and critical packets wait for the regulator's tokens on the way.
// R and B come back from the reorder buffer's output registers with both IDs,
// the AXI ID looked up there in the ID tables of this unit.
module gx_initiator
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0,
  parameter type axi_req_t = gx_axi_pkg::gx_axi_req128_t,
  parameter type axi_rsp_t = gx_axi_pkg::gx_axi_rsp128_t,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                                                  clk,
  input  logic                                                  rst_n,
  // AXI slave at the flit width
  input  axi_req_t                                              axi_req,
  output axi_rsp_t                                              axi_rsp,
  input  logic                                                  ep_in_reset,
  output logic                                                  ep_hold,
  // configuration
  input  gx_region_t   [Cfg.NumRegions-1:0]                     regions,
  input  logic         [               3:0]                     qos_thresh,
  input  logic         [              10:0]                     qos_rate,
  input  logic         [               9:0]                     qos_depth,
  input  logic         [TimestampWidth-1:0]                     timestamp,
  // reorder buffer reservations
  output logic                                                  rd_req_valid,
  input  logic                                                  rd_req_ready,
  output logic         [  LocalIdWidth-1:0]                     rd_req_id,
  output logic                                                  rd_req_crit,
  output logic                                                  rd_req_first,
  output logic                                                  rd_req_last,
  output logic                                                  rd_req_decerr,
  output logic         [               9:0]                     rd_req_beats_m1,
  input  logic         [      TagWidth-1:0]                     rd_req_tag,
  input  logic                                                  rd_room,
  output logic                                                  rd_fast_valid,
  output logic                                                  rd_fast_crit,
  output logic         [  LocalIdWidth-1:0]                     rd_fast_id,
  output logic                                                  rd_fast_last,
  output logic         [               9:0]                     rd_fast_beats_m1,
  output logic                                                  rd_grant_possible,
  output logic                                                  wr_req_valid,
  input  logic                                                  wr_req_ready,
  output logic         [  LocalIdWidth-1:0]                     wr_req_id,
  output logic                                                  wr_req_crit,
  output logic                                                  wr_req_decerr,
  input  logic         [      TagWidth-1:0]                     wr_req_tag,
  // AXI ID of every local ID, per direction
  output logic         [    Cfg.NumIds-1:0][Cfg.AxiIdWidth-1:0] r_id_table,
  output logic         [    Cfg.NumIds-1:0][Cfg.AxiIdWidth-1:0] b_id_table,
  // reorder buffer R and B
  input  logic                                                  r_valid,
  output logic                                                  r_ready,
  input  logic         [  LocalIdWidth-1:0]                     r_id,
  input  logic         [Cfg.AxiIdWidth-1:0]                     r_axi_id,
  input  logic         [ Cfg.FlitWidth-1:0]                     r_data,
  input  logic         [               1:0]                     r_resp,
  input  logic                                                  r_last,
  input  logic                                                  b_valid,
  output logic                                                  b_ready,
  input  logic         [  LocalIdWidth-1:0]                     b_id,
  input  logic         [Cfg.AxiIdWidth-1:0]                     b_axi_id,
  input  logic         [               1:0]                     b_resp,
  // packet streams, VC 0 and 1
  output logic         [               1:0]                     inj_valid,
  output gx_flit_ctl_t [               1:0]                     inj_ctl,
  output logic         [               1:0][  PayloadWidth-1:0] inj_payload,
  input  logic         [               1:0]                     inj_ready,
  // unmapped burst events
  output gx_err_t                                               err
);

  localparam int unsigned NumSlots = Cfg.InitWrStageSlots;
  localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned IdWidth = Cfg.AxiIdWidth;
  localparam int unsigned MyNode = MyY * Cfg.MeshX + MyX;

  if ($bits(
      axi_req.w.data
    ) != Cfg.FlitWidth || $bits(
      axi_rsp.r.data
    ) != Cfg.FlitWidth || $bits(
      axi_req.ar.id
    ) != IdWidth) begin : g_bundle_check
    $error("AXI bundles must be %0d bits wide with %0d-bit IDs", Cfg.FlitWidth, IdWidth);
  end
  if (Cfg.NumIds != (1 << LocalIdWidth)) begin : g_ids_check
    $error("NumIds %0d must equal 2**LocalIdWidth", Cfg.NumIds);
  end

  typedef struct packed {
    logic                 crit;
    logic [AddrWidth-1:0] addr;
  } event_t;

  // Ready outputs stay low in reset and in the cycle after it
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // Port side reset. We take no new request until everything accepted before it
  // has finished, fill the W beats still owed and drop the responses.
  logic ar_slot_busy;
  logic aw_queue_busy;
  logic rd_any_busy;
  logic wr_any_busy;
  logic flush_q;
  logic flush;
  logic accept_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= 1'b0;
    else
      flush_q <= ep_in_reset || (flush_q && (rd_any_busy || wr_any_busy || ar_slot_busy || aw_queue_busy));
  end

  assign flush      = ep_in_reset || flush_q;
  assign ep_hold    = flush_q;
  assign accept_run = run_q && !flush;

  // Class of new bursts and the regulator's releases
  logic                                          ar_crit;
  logic                                          aw_crit;
  logic                                          held_valid;
  logic     [             3:0]                   held_beats_m1;
  logic                                          held_paid;
  logic                                          held_taken;
  logic                                          port_crit_valid;
  logic                                          port_fits;
  logic     [             3:0]                   port_fits_beats_m1;
  logic     [             3:0]                   port_wide_beats_m1;
  logic                                          port_open;
  logic                                          port_paid;
  logic                                          port_taken;
  logic     [             1:0]                   read_valid;
  gx_head_t [             1:0]                   read_head;
  logic     [             1:0]                   read_taken;
  logic     [             1:0]                   staged_paid;
  logic                                          write_paid;

  // ID maps
  logic     [             1:0][     IdWidth-1:0] rd_id_lookup;
  logic     [     IdWidth-1:0]                   rd_id_lookup_next;
  logic     [             1:0]                   rd_id_lookup_crit;
  logic     [             1:0]                   rd_id_ok;
  logic     [             1:0][LocalIdWidth-1:0] rd_id_local;
  logic     [             1:0]                   rd_id_accept;
  logic     [     IdWidth-1:0]                   wr_id_lookup;
  logic                                          wr_id_lookup_crit;
  logic                                          wr_id_ok;
  logic     [LocalIdWidth-1:0]                   wr_id_local;
  logic                                          wr_id_accept;
  logic                                          unused_wr_second_ok;
  logic     [LocalIdWidth-1:0]                   unused_wr_second_local;

  gx_init_idmap #(
    .NumIds (Cfg.NumIds),
    .IdWidth(IdWidth)
  ) u_rd_ids (
    .clk          (clk),
    .rst_n        (rst_n),
    .lookup_id    (rd_id_lookup),
    .lookup_crit  (rd_id_lookup_crit),
    .lookup_ok    (rd_id_ok),
    .lookup_local (rd_id_local),
    .accept       (rd_id_accept),
    .accept_side  (ar_slot_busy),
    .held_id_next (rd_id_lookup_next),
    .release_valid(r_valid && r_ready && r_last),
    .release_local(r_id),
    .id_table     (r_id_table),
    .any_busy     (rd_any_busy)
  );

  gx_init_idmap #(
    .NumIds (Cfg.NumIds),
    .IdWidth(IdWidth)
  ) u_wr_ids (
    .clk          (clk),
    .rst_n        (rst_n),
    .lookup_id    ({IdWidth'(0), wr_id_lookup}),
    .lookup_crit  ({1'b0, wr_id_lookup_crit}),
    .lookup_ok    ({unused_wr_second_ok, wr_id_ok}),
    .lookup_local ({unused_wr_second_local, wr_id_local}),
    .accept       ({1'b0, wr_id_accept}),
    .accept_side  (1'b0),
    .held_id_next (IdWidth'(0)),
    .release_valid(b_valid && b_ready),
    .release_local(b_id),
    .id_table     (b_id_table),
    .any_busy     (wr_any_busy)
  );

  // Read path
  logic           ar_ready;
  logic     [1:0] stream_ok;
  logic           issue_valid;
  logic           issue_crit;
  gx_head_t [1:0] issue_head;
  logic     [1:0] issue_want;
  logic     [1:0] err_ready;
  logic     [1:0] err_new;
  event_t   [1:0] err_event;

  gx_init_read #(
    .Cfg(Cfg),
    .MyX(MyX),
    .MyY(MyY)
  ) u_read (
    .clk              (clk),
    .rst_n            (rst_n),
    .run              (run_q),
    .accept_run       (accept_run),
    .ar_valid         (axi_req.ar_valid),
    .ar_ready         (ar_ready),
    .ar_id            (axi_req.ar.id),
    .ar_addr          (axi_req.ar.addr),
    .ar_len           (axi_req.ar.len),
    .ar_size          (axi_req.ar.size),
    .ar_burst         (axi_req.ar.burst),
    .ar_cache         (axi_req.ar.cache),
    .ar_prot          (axi_req.ar.prot),
    .ar_qos           (axi_req.ar.qos),
    .ar_crit          (ar_crit),
    .regions          (regions),
    .timestamp        (timestamp),
    .slot_busy        (ar_slot_busy),
    .id_lookup        (rd_id_lookup),
    .id_lookup_next   (rd_id_lookup_next),
    .id_lookup_crit   (rd_id_lookup_crit),
    .id_ok            (rd_id_ok),
    .id_local         (rd_id_local),
    .id_accept        (rd_id_accept),
    .stream_ok        (stream_ok),
    .held_valid       (held_valid),
    .held_beats_m1    (held_beats_m1),
    .held_paid        (held_paid),
    .held_taken       (held_taken),
    .port_crit_valid  (port_crit_valid),
    .port_fits        (port_fits),
    .port_fits_beats_m1(port_fits_beats_m1),
    .port_wide_beats_m1(port_wide_beats_m1),
    .port_open        (port_open),
    .port_paid        (port_paid),
    .port_taken       (port_taken),
    .issue_valid      (issue_valid),
    .issue_crit       (issue_crit),
    .issue_head       (issue_head),
    .issue_want       (issue_want),
    .rd_req_valid     (rd_req_valid),
    .rd_req_ready     (rd_req_ready),
    .rd_req_id        (rd_req_id),
    .rd_req_crit      (rd_req_crit),
    .rd_req_first     (rd_req_first),
    .rd_req_last      (rd_req_last),
    .rd_req_decerr    (rd_req_decerr),
    .rd_req_beats_m1  (rd_req_beats_m1),
    .rd_req_tag       (rd_req_tag),
    .rd_room          (rd_room),
    .rd_fast_valid    (rd_fast_valid),
    .rd_fast_crit     (rd_fast_crit),
    .rd_fast_id       (rd_fast_id),
    .rd_fast_last     (rd_fast_last),
    .rd_fast_beats_m1 (rd_fast_beats_m1),
    .rd_grant_possible(rd_grant_possible),
    .err_ready        (err_ready[0]),
    .err_valid        (err_new[0]),
    .err_crit         (err_event[0].crit),
    .err_addr         (err_event[0].addr)
  );

  // Both classes of read head go straight to their stream
  assign read_valid = {issue_valid && !issue_crit, issue_valid && issue_crit};
  assign read_head  = issue_head;

  // Write path
  logic                                       aw_ready;
  logic                                       w_ready;
  logic                                       piece_valid;
  logic                                       piece_ready;
  gx_head_t                                   piece_head;
  logic                                       piece_drop;
  logic     [             9:0]                piece_drop_beats_m1;
  logic                                       drop_done;
  logic     [             1:0]                staged_valid;
  gx_head_t [             1:0]                staged_head;
  logic     [             1:0][SlotWidth-1:0] staged_slot;
  logic     [             1:0]                staged_pop;
  logic                                       ram_rd_en;
  logic     [   SlotWidth-1:0]                ram_rd_addr;
  logic     [PayloadWidth-1:0]                ram_rd_data;

  gx_init_wseq #(
    .Cfg(Cfg),
    .MyX(MyX),
    .MyY(MyY)
  ) u_wseq (
    .clk                (clk),
    .rst_n              (rst_n),
    .run                (accept_run),
    .aw_valid           (axi_req.aw_valid),
    .aw_ready           (aw_ready),
    .aw_id              (axi_req.aw.id),
    .queue_busy         (aw_queue_busy),
    .aw_addr            (axi_req.aw.addr),
    .aw_len             (axi_req.aw.len),
    .aw_size            (axi_req.aw.size),
    .aw_burst           (axi_req.aw.burst),
    .aw_cache           (axi_req.aw.cache),
    .aw_prot            (axi_req.aw.prot),
    .aw_qos             (axi_req.aw.qos),
    .aw_crit            (aw_crit),
    .regions            (regions),
    .id_lookup          (wr_id_lookup),
    .id_lookup_crit     (wr_id_lookup_crit),
    .id_ok              (wr_id_ok),
    .id_local           (wr_id_local),
    .id_accept          (wr_id_accept),
    .err_ready          (err_ready[1]),
    .err_valid          (err_new[1]),
    .err_crit           (err_event[1].crit),
    .err_addr           (err_event[1].addr),
    .wr_req_valid       (wr_req_valid),
    .wr_req_ready       (wr_req_ready),
    .wr_req_id          (wr_req_id),
    .wr_req_crit        (wr_req_crit),
    .wr_req_decerr      (wr_req_decerr),
    .wr_req_tag         (wr_req_tag),
    .piece_valid        (piece_valid),
    .piece_ready        (piece_ready),
    .piece_head         (piece_head),
    .piece_drop         (piece_drop),
    .piece_drop_beats_m1(piece_drop_beats_m1),
    .drop_done          (drop_done)
  );

  gx_init_wstage #(
    .Cfg(Cfg)
  ) u_wstage (
    .clk                (clk),
    .rst_n              (rst_n),
    .run                (run_q),
    .fill               (flush),
    .w_valid            (axi_req.w_valid),
    .w_ready            (w_ready),
    .w_data             (axi_req.w.data),
    .w_strb             (axi_req.w.strb),
    .w_last             (axi_req.w.last),
    .piece_valid        (piece_valid),
    .piece_ready        (piece_ready),
    .piece_head         (piece_head),
    .piece_drop         (piece_drop),
    .piece_drop_beats_m1(piece_drop_beats_m1),
    .drop_done          (drop_done),
    .staged_valid       (staged_valid),
    .staged_head        (staged_head),
    .staged_slot        (staged_slot),
    .staged_pop         (staged_pop),
    .ram_rd_en          (ram_rd_en),
    .ram_rd_addr        (ram_rd_addr),
    .ram_rd_data        (ram_rd_data)
  );

  // QoS regulator
  gx_init_qos u_qos (
    .clk          (clk),
    .rst_n        (rst_n),
    .qos_thresh   (qos_thresh),
    .qos_rate     (qos_rate),
    .qos_depth    (qos_depth),
    .ar_qos       (axi_req.ar.qos),
    .aw_qos       (axi_req.aw.qos),
    .ar_crit      (ar_crit),
    .aw_crit      (aw_crit),
    .read_valid   (held_valid),
    .read_beats_m1(held_beats_m1),
    .read_paid    (held_paid),
    .read_pop     (held_taken),
    .port_valid   (port_crit_valid),
    .port_fits    (port_fits),
    .port_fits_beats_m1(port_fits_beats_m1),
    .port_wide_beats_m1(port_wide_beats_m1),
    .port_open    (port_open),
    .port_paid    (port_paid),
    .port_pop     (port_taken),
    .write_valid  (staged_valid[0]),
    .write_head   (staged_head[0]),
    .write_paid   (write_paid),
    .write_pop    (staged_pop[0])
  );

  assign staged_paid = {1'b1, write_paid};

  // Packet streams
  gx_init_inject #(
    .Cfg(Cfg)
  ) u_inject (
    .clk         (clk),
    .rst_n       (rst_n),
    .timestamp   (timestamp),
    .read_valid  (read_valid),
    .read_want   (issue_want),
    .read_head   (read_head),
    .read_taken  (read_taken),
    .stream_ok   (stream_ok),
    .staged_valid(staged_valid),
    .staged_paid (staged_paid),
    .staged_head (staged_head),
    .staged_slot (staged_slot),
    .staged_pop  (staged_pop),
    .ram_rd_en   (ram_rd_en),
    .ram_rd_addr (ram_rd_addr),
    .ram_rd_data (ram_rd_data),
    .inj_valid   (inj_valid),
    .inj_ctl     (inj_ctl),
    .inj_payload (inj_payload),
    .inj_ready   (inj_ready)
  );

  // AXI responses from the reorder buffer. While a port reset is flushed they
  // are dropped here, which puts one gate of the flush behind its registers.
  assign r_ready = axi_req.r_ready || flush;
  assign b_ready = axi_req.b_ready || flush;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready  = w_ready;
    axi_rsp.b_valid  = b_valid && !flush;
    axi_rsp.b.id     = b_axi_id;
    axi_rsp.b.resp   = b_resp;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.r_valid  = r_valid && !flush;
    axi_rsp.r.id     = r_axi_id;
    axi_rsp.r.data   = r_data;
    axi_rsp.r.resp   = r_resp;
    axi_rsp.r.last   = r_last;
  end

  // Unmapped burst events, one per cycle, reads and writes taking turns. A free
  // event register follows the event on offer, so the late decision of the
  // request paths sets only the pending bit.
  logic    [1:0] pending_q;
  event_t  [1:0] pending_event_q;
  logic          turn_q;
  logic    [1:0] drain;
  gx_err_t       err_q;

  assign drain[0]  = pending_q[0] && (!pending_q[1] || !turn_q);
  assign drain[1]  = pending_q[1] && (!pending_q[0] || turn_q);
  assign err_ready = ~pending_q | drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      turn_q    <= 1'b0;
      err_q     <= '0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (err_new[d]) pending_q[d] <= 1'b1;
        else if (drain[d]) pending_q[d] <= 1'b0;
      end
      if (|drain) turn_q <= drain[0];
      err_q       <= '0;
      err_q.valid <= |drain;
      err_q.kind  <= ErrDecode;
      err_q.node  <= NodeWidth'(MyNode);
      err_q.write <= drain[1];
      err_q.crit  <= drain[1] ? pending_event_q[1].crit : pending_event_q[0].crit;
      err_q.addr  <= drain[1] ? pending_event_q[1].addr : pending_event_q[0].addr;
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (err_ready[d]) pending_event_q[d] <= err_event[d];
    end
  end

  assign err = err_q;

`ifndef SYNTHESIS
  r_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) axi_rsp.r_valid && !axi_req.r_ready |=>
      axi_rsp.r_valid);

  r_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) axi_rsp.r_valid && !axi_req.r_ready |=>
      $stable(
    axi_rsp.r
  ));

  b_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) axi_rsp.b_valid && !axi_req.b_ready |=>
      axi_rsp.b_valid);

  b_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) axi_rsp.b_valid && !axi_req.b_ready |=>
      $stable(
    axi_rsp.b
  ));

  no_transfer_in_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run_q || flush |-> !axi_rsp.ar_ready && !axi_rsp.aw_ready && !axi_rsp.w_ready);

  read_event_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) err_new[0] |-> err_ready[0]);

  write_event_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) err_new[1] |-> err_ready[1]);

  dropped_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q[0] && !drain[0] |=> $stable(
    pending_event_q[0]
  ));

  bulk_read_head_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fast_valid && !rd_fast_crit |=> inj_valid[1] && inj_ctl[1].head);

  crit_read_head_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fast_valid && rd_fast_crit |=> inj_valid[0] && inj_ctl[0].head);

  ar_slot_holds_one :
  assert property (@(posedge clk) disable iff (!rst_n) ar_slot_busy |-> !axi_rsp.ar_ready);

  read_on_free_stream :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid == read_taken);
`endif

endmodule

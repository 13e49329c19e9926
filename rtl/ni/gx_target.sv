// Target network interface
//
// Request packets from the router's local output are ejected into one buffer
// per request VC and turned into AXI bursts at the flit width. Every request
// takes an entry of the return-ID table of its direction and class, whose index
// is the AXI ID at the port. Reads reserve response staging before ARVALID, and
// writes are staged whole before AWVALID. Responses are collected in the
// staging RAM and leave as whole packets on VC 2 and VC 3.
module gx_target
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  // the width in which AR and AW are presented, narrower than the flit only
  // where the converter takes them in port beats
  parameter gx_ep_width_e PortWidth = gx_ep_width_e'($clog2(Cfg.FlitWidth / 64)),
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0,
  parameter type axi_req_t = gx_axi_pkg::gx_axi_req128_t,
  parameter type axi_rsp_t = gx_axi_pkg::gx_axi_rsp128_t,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                                                clk,
  input  logic                                                rst_n,
  // every ejected flit, of which VC 0 and 1 are taken here
  input  gx_flit_ctl_t                                        ej_ctl,
  input  logic         [  PayloadWidth-1:0]                   ej_payload,
  output logic         [        NumVcs-1:0]                   ej_credit,
  // AXI master at the flit width
  output axi_req_t                                            axi_req,
  input  axi_rsp_t                                            axi_rsp,
  // R and B made up by the converter for a port in reset, low where no
  // converter makes any up
  input  logic                                                r_made = 1'b0,
  input  logic                                                b_made = 1'b0,
  // the converter's port is in reset or still answering for one
  input  logic                                                ep_in_reset,
  // the converter has just seen its port go down, low where it never does
  input  logic                                                port_lost = 1'b0,
  // the converter can take one more AR or AW
  input  logic                                                ar_room,
  input  logic                                                aw_room,
  // AR and AW as loaded, in network beats, the AR a cycle after its load
  output logic                                                ar_loaded,
  output gx_axi_pkg::gx_axi_ax_t                              ar_loaded_ax,
  output logic                                                aw_loaded,
  output gx_axi_pkg::gx_axi_ax_t                              aw_loaded_ax,
  // W bursts loaded whose WLAST has not been handed over
  output logic                                                w_owed,
  // mesh timestamp
  input  logic         [TimestampWidth-1:0]                   timestamp,
  // response streams, VC 2 and 3
  output logic         [               1:0]                   inj_valid,
  output gx_flit_ctl_t [               1:0]                   inj_ctl,
  output logic         [               1:0][PayloadWidth-1:0] inj_payload,
  input  logic         [               1:0]                   inj_ready,
  // error events of built responses, and unknown-ID responses with bit 1 for B
  output gx_err_t                                             err,
  output logic         [               1:0]                   err_unknown
);

  localparam int unsigned Entries = Cfg.RetIdShare;
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned RespSlotWidth = $clog2(Cfg.RespStageSlots);
  localparam int unsigned RoomWidth = $clog2(Cfg.RespStageSlots + 1);
  localparam int unsigned WrTrackers = 16;
  localparam int unsigned WrSlots = WrTrackers + 4;
  localparam int unsigned WrSlotWidth = $clog2(WrSlots);
  localparam int unsigned SourceWidth = 2 * CoordWidth;
  localparam int unsigned CritSlots = MaxPacketBeats;
  localparam int unsigned Crit = 1;

  if (Entries < Cfg.MeshX * Cfg.MeshY) begin : g_share_check
    $error("RetIdShare %0d is below the %0d nodes of the mesh", Entries, Cfg.MeshX * Cfg.MeshY);
  end
  if (2 * Entries > (1 << Cfg.AxiIdWidth)) begin : g_id_check
    $error("%0d return-ID entries do not fit %0d AXI ID bits", 2 * Entries, Cfg.AxiIdWidth);
  end

  // Request side to tables
  logic                   [                1:0][  SourceWidth-1:0] lookup_source;
  logic                   [                1:0][ LocalIdWidth-1:0] lookup_id;
  logic                   [                1:0]                    rd_lookup_ok;
  logic                   [                1:0][   EntryWidth-1:0] rd_lookup_entry;
  logic                   [                1:0]                    wr_lookup_ok;
  logic                   [                1:0][   EntryWidth-1:0] wr_lookup_entry;
  logic                   [                1:0]                    rd_table_alloc;
  logic                   [                1:0]                    rd_table_alloc_link;
  logic                   [    SourceWidth-1:0]                    link_source;
  logic                   [   LocalIdWidth-1:0]                    link_id;
  logic                   [                1:0]                    rd_link_ok;
  logic                   [                1:0][   EntryWidth-1:0] rd_link_entry;
  logic                   [                1:0]                    wr_link_unused;
  logic                   [                1:0][   EntryWidth-1:0] wr_link_entry_unused;
  logic                   [                1:0]                    wr_table_alloc;
  logic                   [                1:0]                    wr_table_last;

  // Request side to response side
  logic                                                            rd_alloc_valid;
  logic                                                            rd_alloc_crit;
  logic                   [     EntryWidth-1:0]                    rd_alloc_entry;
  gx_head_t                                                        rd_alloc_head;
  logic                   [                1:0][    RoomWidth-1:0] rd_room;
  logic                                                            wr_alloc_valid;
  logic                                                            wr_alloc_crit;
  logic                   [     EntryWidth-1:0]                    wr_alloc_entry;
  gx_head_t                                                        wr_alloc_head;
  logic                   [                1:0]                    wr_tracker_free;
  logic                                                            wr_alloc_drop;
  logic                   [                1:0]                    wr_drop_free;

  // Response side to tables
  logic                   [                1:0]                    rd_append;
  logic                   [     EntryWidth-1:0]                    rd_append_entry;
  logic                   [  RespSlotWidth-1:0]                    rd_append_tracker;
  logic                   [     EntryWidth-1:0]                    rd_front_entry;
  logic                   [                1:0]                    rd_front_valid;
  logic                   [                1:0][RespSlotWidth-1:0] rd_front_tracker;
  logic                   [                1:0]                    rd_retire;
  logic                   [                1:0]                    wr_append;
  logic                   [     EntryWidth-1:0]                    wr_append_entry;
  logic                   [    WrSlotWidth-1:0]                    wr_append_tracker;
  logic                   [     EntryWidth-1:0]                    wr_front_entry;
  logic                   [                1:0]                    wr_front_valid;
  logic                   [                1:0][  WrSlotWidth-1:0] wr_front_tracker;
  logic                   [     EntryWidth-1:0]                    wr_peek_entry;
  logic                   [                1:0]                    wr_peek_valid;
  logic                   [                1:0][  WrSlotWidth-1:0] wr_peek_tracker;
  logic                   [                1:0]                    wr_retire;
  logic                   [                1:0]                    wr_retire_resp;
  logic                                                            wr_retire_last;
  logic                   [                1:0][              1:0] wr_merged_resp;
  logic                   [                1:0][     EntryWidth:0] rd_used;
  logic                   [                1:0][              1:0] rd_merged_unused;
  logic                   [                1:0][     EntryWidth:0] wr_used;
  logic                   [                1:0]                    rd_peek_unused;
  logic                   [                1:0][RespSlotWidth-1:0] rd_peek_tracker_unused;

  // AXI channels
  gx_axi_pkg::gx_axi_ax_t                                          ar;
  logic                                                            ar_valid;
  gx_axi_pkg::gx_axi_ax_t                                          aw;
  logic                                                            aw_valid;
  logic                   [  Cfg.FlitWidth-1:0]                    w_data;
  logic                   [Cfg.FlitWidth/8-1:0]                    w_strb;
  logic                                                            w_last;
  logic                                                            w_valid;
  logic                                                            resp_ready;

  gx_tgt_req #(
    .Cfg      (Cfg),
    .PortWidth(PortWidth)
  ) u_req (
    .clk                (clk),
    .rst_n              (rst_n),
    .ej_ctl             (ej_ctl),
    .ej_payload         (ej_payload),
    .ej_credit          (ej_credit),
    .lookup_source      (lookup_source),
    .lookup_id          (lookup_id),
    .rd_lookup_ok       (rd_lookup_ok),
    .rd_lookup_entry    (rd_lookup_entry),
    .wr_lookup_ok       (wr_lookup_ok),
    .wr_lookup_entry    (wr_lookup_entry),
    .link_source        (link_source),
    .link_id            (link_id),
    .rd_link_ok         (rd_link_ok),
    .rd_link_entry      (rd_link_entry),
    .rd_table_alloc     (rd_table_alloc),
    .rd_table_alloc_link(rd_table_alloc_link),
    .wr_table_alloc     (wr_table_alloc),
    .wr_table_last      (wr_table_last),
    .rd_alloc_valid     (rd_alloc_valid),
    .rd_alloc_crit      (rd_alloc_crit),
    .rd_alloc_entry     (rd_alloc_entry),
    .rd_alloc_head      (rd_alloc_head),
    .rd_room            (rd_room),
    .wr_alloc_valid     (wr_alloc_valid),
    .wr_alloc_crit      (wr_alloc_crit),
    .wr_alloc_entry     (wr_alloc_entry),
    .wr_alloc_head      (wr_alloc_head),
    .wr_tracker_free    (wr_tracker_free),
    .wr_alloc_drop      (wr_alloc_drop),
    .wr_drop_free       (wr_drop_free),
    .ep_in_reset        (ep_in_reset),
    .port_lost          (port_lost),
    .ar                 (ar),
    .ar_valid           (ar_valid),
    .ar_ready           (axi_rsp.ar_ready),
    .ar_room            (ar_room),
    .ar_loaded          (ar_loaded),
    .ar_loaded_ax       (ar_loaded_ax),
    .aw                 (aw),
    .aw_valid           (aw_valid),
    .aw_ready           (axi_rsp.aw_ready),
    .aw_room            (aw_room),
    .aw_loaded          (aw_loaded),
    .aw_loaded_ax       (aw_loaded_ax),
    .w_owed             (w_owed),
    .w_data             (w_data),
    .w_strb             (w_strb),
    .w_last             (w_last),
    .w_valid            (w_valid),
    .w_ready            (axi_rsp.w_ready)
  );

  // Return-ID tables, [class] with 0 for bulk
  for (genvar cls = 0; cls < 2; cls++) begin : g_table
    gx_tgt_idtable #(
      .Entries     (Entries),
      .Trackers    ((cls == Crit) ? CritSlots : Cfg.RespStageSlots),
      .TrackerWidth(RespSlotWidth),
      .MaxCount    (Cfg.RespStageSlots + Entries),
      .Write       (1'b0)
    ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_source (lookup_source[cls]),
      .lookup_id     (lookup_id[cls]),
      .lookup_ok     (rd_lookup_ok[cls]),
      .lookup_entry  (rd_lookup_entry[cls]),
      .link_source   (link_source),
      .link_id       (link_id),
      .link_ok       (rd_link_ok[cls]),
      .link_entry    (rd_link_entry[cls]),
      .alloc         (rd_table_alloc[cls]),
      .alloc_link    (rd_table_alloc_link[cls]),
      .alloc_last    (1'b1),
      .append        (rd_append[cls]),
      .append_entry  (rd_append_entry),
      .append_tracker(rd_append_tracker),
      .front_entry   (rd_front_entry),
      .front_valid   (rd_front_valid[cls]),
      .front_tracker (rd_front_tracker[cls]),
      .peek_entry    ('0),
      .peek_valid    (rd_peek_unused[cls]),
      .peek_tracker  (rd_peek_tracker_unused[cls]),
      .retire        (rd_retire[cls]),
      .retire_resp   (2'b00),
      .retire_last   (1'b1),
      .merged_resp   (rd_merged_unused[cls]),
      .used          (rd_used[cls])
    );

    gx_tgt_idtable #(
      .Entries     (Entries),
      .Trackers    (1 << WrSlotWidth),
      .TrackerWidth(WrSlotWidth),
      .MaxCount    (2 * WrTrackers + Cfg.WrStageBulk),
      .Write       (1'b1)
    ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_source (lookup_source[cls]),
      .lookup_id     (lookup_id[cls]),
      .lookup_ok     (wr_lookup_ok[cls]),
      .lookup_entry  (wr_lookup_entry[cls]),
      .link_source   ('0),
      .link_id       ('0),
      .link_ok       (wr_link_unused[cls]),
      .link_entry    (wr_link_entry_unused[cls]),
      .alloc         (wr_table_alloc[cls]),
      .alloc_link    (1'b0),
      .alloc_last    (wr_table_last[cls]),
      .append        (wr_append[cls]),
      .append_entry  (wr_append_entry),
      .append_tracker(wr_append_tracker),
      .front_entry   (wr_front_entry),
      .front_valid   (wr_front_valid[cls]),
      .front_tracker (wr_front_tracker[cls]),
      .peek_entry    (wr_peek_entry),
      .peek_valid    (wr_peek_valid[cls]),
      .peek_tracker  (wr_peek_tracker[cls]),
      .retire        (wr_retire[cls]),
      .retire_resp   (wr_retire_resp),
      .retire_last   (wr_retire_last),
      .merged_resp   (wr_merged_resp[cls]),
      .used          (wr_used[cls])
    );
  end

  gx_tgt_rsp #(
    .Cfg(Cfg),
    .MyX(MyX),
    .MyY(MyY)
  ) u_rsp (
    .clk              (clk),
    .rst_n            (rst_n),
    .resp_ready       (resp_ready),
    .r_valid          (axi_rsp.r_valid),
    .r_id             (axi_rsp.r.id),
    .r_data           (axi_rsp.r.data),
    .r_resp           (axi_rsp.r.resp),
    .r_last           (axi_rsp.r.last),
    .r_made           (r_made),
    .b_valid          (axi_rsp.b_valid),
    .b_id             (axi_rsp.b.id),
    .b_resp           (axi_rsp.b.resp),
    .b_made           (b_made),
    .rd_alloc_valid   (rd_alloc_valid),
    .rd_alloc_crit    (rd_alloc_crit),
    .rd_alloc_entry   (rd_alloc_entry),
    .rd_alloc_head    (rd_alloc_head),
    .rd_room          (rd_room),
    .wr_alloc_valid   (wr_alloc_valid),
    .wr_alloc_crit    (wr_alloc_crit),
    .wr_alloc_entry   (wr_alloc_entry),
    .wr_alloc_head    (wr_alloc_head),
    .wr_tracker_free  (wr_tracker_free),
    .wr_alloc_drop    (wr_alloc_drop),
    .wr_drop_free     (wr_drop_free),
    .rd_append        (rd_append),
    .rd_append_entry  (rd_append_entry),
    .rd_append_tracker(rd_append_tracker),
    .rd_front_entry   (rd_front_entry),
    .rd_front_valid   (rd_front_valid),
    .rd_front_tracker (rd_front_tracker),
    .rd_retire        (rd_retire),
    .wr_append        (wr_append),
    .wr_append_entry  (wr_append_entry),
    .wr_append_tracker(wr_append_tracker),
    .wr_front_entry   (wr_front_entry),
    .wr_front_valid   (wr_front_valid),
    .wr_front_tracker (wr_front_tracker),
    .wr_peek_entry    (wr_peek_entry),
    .wr_peek_valid    (wr_peek_valid),
    .wr_peek_tracker  (wr_peek_tracker),
    .wr_retire        (wr_retire),
    .wr_retire_resp   (wr_retire_resp),
    .wr_retire_last   (wr_retire_last),
    .wr_merged_resp   (wr_merged_resp),
    .timestamp        (timestamp),
    .inj_valid        (inj_valid),
    .inj_ctl          (inj_ctl),
    .inj_payload      (inj_payload),
    .inj_ready        (inj_ready),
    .err              (err),
    .err_unknown      (err_unknown)
  );

  // AXI master port
  always_comb begin
    axi_req          = '0;
    axi_req.ar.id    = ar.id;
    axi_req.ar.addr  = ar.addr;
    axi_req.ar.len   = ar.len;
    axi_req.ar.size  = ar.size;
    axi_req.ar.burst = ar.burst;
    axi_req.ar.lock  = ar.lock;
    axi_req.ar.cache = ar.cache;
    axi_req.ar.prot  = ar.prot;
    axi_req.ar.qos   = ar.qos;
    axi_req.ar_valid = ar_valid;
    axi_req.aw.id    = aw.id;
    axi_req.aw.addr  = aw.addr;
    axi_req.aw.len   = aw.len;
    axi_req.aw.size  = aw.size;
    axi_req.aw.burst = aw.burst;
    axi_req.aw.lock  = aw.lock;
    axi_req.aw.cache = aw.cache;
    axi_req.aw.prot  = aw.prot;
    axi_req.aw.qos   = aw.qos;
    axi_req.aw_valid = aw_valid;
    axi_req.w.data   = w_data;
    axi_req.w.strb   = w_strb;
    axi_req.w.last   = w_last;
    axi_req.w_valid  = w_valid;
    axi_req.b_ready  = resp_ready;
    axi_req.r_ready  = resp_ready;
  end

`ifndef SYNTHESIS
  a_r_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(resp_ready) |-> resp_ready);
  // The streams share one staging read port and rely on the local link taking
  // at most one flit a cycle
  a_one_flit_taken :
  assume property (@(posedge clk) disable iff (!rst_n) !(inj_valid[0] && inj_ready[0] && inj_valid[1] && inj_ready[1]));
  a_credit_request_vcs :
  assert property (@(posedge clk) disable iff (!rst_n) ej_credit[3:2] == '0);
  a_table_used_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_used[0] <= (EntryWidth + 1)'(Entries) && rd_used[1] <= (EntryWidth + 1)'(Entries) &&
      wr_used[0] <= (EntryWidth + 1)'(Entries) && wr_used[1] <= (EntryWidth + 1)'(Entries));
  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> 32'(ar.id) < 2 * Entries);
  a_aw_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> 32'(aw.id) < 2 * Entries);
`endif

endmodule

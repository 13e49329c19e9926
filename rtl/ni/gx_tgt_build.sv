// Head builder and error events of the target's response side
//
// Finished reads and writes queue per class. The first stage picks one,
// critical first and alternating reads and writes within a class, and reads
// its attributes back from the attribute RAMs. The second stage builds the
// response head, hands it to the class stream and frees the write slot.
// The error event of a built response and the dropped R and B of unknown IDs
// leave on lanes of their own, so all three can be raised in one cycle.
module gx_tgt_build
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0,
  localparam int unsigned RespSlotWidth = $clog2(Cfg.RespStageSlots),
  localparam int unsigned WrTrackers = 16,
  localparam int unsigned WrSlots = WrTrackers + 4,
  localparam int unsigned WrSlotWidth = $clog2(WrSlots),
  localparam int unsigned BeatsWidth = $clog2(MaxPacketBeats + 1),
  localparam int unsigned InfoWidth = AddrWidth + 4 + 2 + TagWidth + LocalIdWidth + 2 * CoordWidth,
  localparam int unsigned RdDoneWidth = RespSlotWidth + 5,
  localparam int unsigned WrDoneWidth = WrSlotWidth + 6
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic     [TimestampWidth-1:0] timestamp,
  // finished responses, [class] with 0 for bulk
  input  logic     [               1:0] rd_retire,
  input  logic     [   RdDoneWidth-1:0] rd_done_new,
  output logic     [               1:0] rd_done_valid,
  input  logic     [               1:0] wr_retire,
  input  logic     [   WrDoneWidth-1:0] wr_done_new,
  // responses with an ID that has nothing outstanding
  input  logic                          r_unknown,
  input  logic                          b_unknown,
  // attribute RAM reads, data in the next cycle
  output logic                          info_rd_req,
  output logic     [ RespSlotWidth-1:0] info_rd_slot,
  input  logic     [     InfoWidth-1:0] rd_info,
  output logic                          info_wr_req,
  output logic     [     WrSlotWidth:0] info_wr_index,
  input  logic     [     InfoWidth-1:0] wr_info,
  // class streams
  input  logic     [               1:0] stream_free,
  output logic     [               1:0] stream_load,
  output gx_head_t                      head_new,
  output logic     [    BeatsWidth-1:0] head_beats,
  output logic     [ RespSlotWidth-1:0] head_slot,
  // write slot release
  output logic     [               1:0] wr_free_release,
  output logic     [   WrSlotWidth-1:0] wr_release_tracker,
  // error events of built responses, and unknown-ID responses with bit 1 for B
  output gx_err_t                       err,
  output logic     [               1:0] err_unknown
);

  localparam int unsigned RespSlots = Cfg.RespStageSlots;
  localparam int unsigned CritSlots = MaxPacketBeats;
  localparam int unsigned BulkSlots = RespSlots - CritSlots;
  localparam int unsigned MyNode = MyY * Cfg.MeshX + MyX;
  localparam int unsigned Bulk = 0;
  localparam int unsigned Crit = 1;

  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef logic [RespSlotWidth-1:0] slot_t;
  typedef logic [WrSlotWidth-1:0] wr_slot_t;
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

  if ($bits(
      info_t
    ) != InfoWidth || $bits(
      rd_done_t
    ) != RdDoneWidth || $bits(
      wr_done_t
    ) != WrDoneWidth) begin : g_width_check
    $error("record widths of the head builder do not add up");
  end

  function automatic gx_err_kind_e err_kind(logic [1:0] resp, logic exokay);
    if (resp == RespDecerr) return ErrDecerr;
    if (resp == RespSlverr) return ErrSlverr;
    if (exokay) return ErrExokay;
    return ErrNone;
  endfunction

  // Finished responses per class
  logic     [1:0] rd_done_pop;
  rd_done_t [1:0] rd_done_front;
  logic     [1:0] wr_done_pop;
  wr_done_t [1:0] wr_done_front;
  logic     [1:0] wr_done_valid;
  logic     [1:0] rd_done_full;
  logic     [1:0] wr_done_full;

  for (genvar cls = 0; cls < 2; cls++) begin : g_done
    logic [$clog2(((cls == Crit) ? CritSlots : BulkSlots) + 1)-1:0] rd_done_count;
    logic [$clog2(WrSlots + 1)-1:0] wr_done_count;
    logic unused_counts;

    assign unused_counts = ^{rd_done_count, wr_done_count};

    gx_fifo #(
      .Depth((cls == Crit) ? CritSlots : BulkSlots),
      .Width($bits(rd_done_t))
    ) u_rd_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_retire[cls]),
      .push_data(rd_done_new),
      .pop      (rd_done_pop[cls]),
      .front    (rd_done_front[cls]),
      .valid    (rd_done_valid[cls]),
      .full     (rd_done_full[cls]),
      .count    (rd_done_count)
    );

    gx_fifo #(
      .Depth(WrSlots),
      .Width($bits(wr_done_t))
    ) u_wr_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wr_retire[cls]),
      .push_data(wr_done_new),
      .pop      (wr_done_pop[cls]),
      .front    (wr_done_front[cls]),
      .valid    (wr_done_valid[cls]),
      .full     (wr_done_full[cls]),
      .count    (wr_done_count)
    );
  end

  // Head builder, first stage picks a finished response and reads its attributes
  logic         [1:0] rd_pick;
  logic         [1:0] wr_pick;
  logic         [1:0] rd_ok;
  logic         [1:0] wr_ok;
  logic         [1:0] prefer_write_q;
  logic               build_valid_q;
  logic               build_crit_q;
  logic               build_write_q;
  logic               build_packet_q;
  logic         [1:0] build_resp_q;
  gx_err_kind_e       build_kind_q;
  slot_t              build_tracker_q;

  for (genvar cls = 0; cls < 2; cls++) begin : g_pick
    logic reserved;
    assign reserved = build_valid_q && build_packet_q && build_crit_q == cls[0];
    assign rd_ok[cls] = rd_done_valid[cls] && stream_free[cls] && !reserved;
    assign wr_ok[cls] = wr_done_valid[cls] &&
        (!wr_done_front[cls].last || (stream_free[cls] && !reserved));
  end

  always_comb begin
    rd_pick = '0;
    wr_pick = '0;
    if (rd_ok[Crit] || wr_ok[Crit]) begin
      if (wr_ok[Crit] && (!rd_ok[Crit] || prefer_write_q[Crit])) wr_pick[Crit] = 1'b1;
      else rd_pick[Crit] = 1'b1;
    end else if (rd_ok[Bulk] || wr_ok[Bulk]) begin
      if (wr_ok[Bulk] && (!rd_ok[Bulk] || prefer_write_q[Bulk])) wr_pick[Bulk] = 1'b1;
      else rd_pick[Bulk] = 1'b1;
    end
  end

  assign rd_done_pop   = rd_pick;
  assign wr_done_pop   = wr_pick;
  assign info_rd_req   = |rd_pick;
  assign info_rd_slot  = rd_done_front[rd_pick[Crit]].tracker;
  assign info_wr_req   = |wr_pick;
  assign info_wr_index = {wr_pick[Crit], wr_done_front[wr_pick[Crit]].tracker};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_write_q  <= '0;
      build_valid_q   <= 1'b0;
      build_crit_q    <= 1'b0;
      build_write_q   <= 1'b0;
      build_packet_q  <= 1'b0;
      build_resp_q    <= '0;
      build_kind_q    <= ErrNone;
      build_tracker_q <= '0;
    end else begin
      for (int cls = 0; cls < 2; cls++) begin
        if (rd_pick[cls] || wr_pick[cls]) prefer_write_q[cls] <= rd_pick[cls];
      end
      build_valid_q <= |{rd_pick, wr_pick};
      if (|rd_pick) begin
        build_crit_q <= rd_pick[Crit];
        build_write_q <= 1'b0;
        build_packet_q <= 1'b1;
        build_resp_q <= rd_done_front[rd_pick[Crit]].resp;
        build_kind_q <= err_kind(
          rd_done_front[rd_pick[Crit]].log_resp, rd_done_front[rd_pick[Crit]].exokay
        );
        build_tracker_q <= rd_done_front[rd_pick[Crit]].tracker;
      end else if (|wr_pick) begin
        build_crit_q <= wr_pick[Crit];
        build_write_q <= 1'b1;
        build_packet_q <= wr_done_front[wr_pick[Crit]].last;
        build_resp_q <= wr_done_front[wr_pick[Crit]].merged_resp;
        build_kind_q <= err_kind(
          wr_done_front[wr_pick[Crit]].piece_resp, wr_done_front[wr_pick[Crit]].exokay
        );
        build_tracker_q <= slot_t'(wr_done_front[wr_pick[Crit]].tracker);
      end
    end
  end

  // Second stage builds the head and frees the write tracker
  info_t build_info;

  assign build_info = build_write_q ? wr_info : rd_info;

  always_comb begin
    head_new = '0;
    head_new.resp = build_resp_q;
    head_new.timestamp = timestamp;
    head_new.beats_m1 = build_write_q ? 4'd0 : build_info.beats_m1;
    head_new.tag = build_info.tag;
    head_new.local_id = build_info.local_id;
    head_new.crit = build_crit_q;
    head_new.msg = build_write_q ? MsgWriteResp : MsgReadResp;
    head_new.split_first = build_write_q ? 1'b1 : build_info.split_first;
    head_new.split_last = build_write_q ? 1'b1 : build_info.split_last;
    head_new.src_x = gx_coord_t'(MyX);
    head_new.src_y = gx_coord_t'(MyY);
    head_new.dst_x = build_info.src_x;
    head_new.dst_y = build_info.src_y;
    head_new.port =
      gx_xy_route(gx_coord_t'(MyX), gx_coord_t'(MyY), build_info.src_x, build_info.src_y);
  end

  assign head_beats = build_write_q ? '0 : beats_t'(build_info.beats_m1) + 1'b1;
  assign stream_load = {
    build_valid_q && build_packet_q && build_crit_q,
    build_valid_q && build_packet_q && !build_crit_q
  };
  assign wr_free_release = {
    build_valid_q && build_write_q && build_crit_q, build_valid_q && build_write_q && !build_crit_q
  };
  assign wr_release_tracker = wr_slot_t'(build_tracker_q);

  // Error event lanes
  gx_err_t    build_err_new;
  gx_err_t    err_q;
  logic [1:0] unknown_q;

  always_comb begin
    build_err_new       = '0;
    build_err_new.valid = build_valid_q && build_kind_q != ErrNone;
    build_err_new.kind  = build_kind_q;
    build_err_new.node  = NodeWidth'(MyNode);
    build_err_new.write = build_write_q;
    build_err_new.crit  = build_crit_q;
    build_err_new.addr  = build_info.addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q     <= '0;
      unknown_q <= '0;
    end else begin
      err_q     <= build_err_new.valid ? build_err_new : '0;
      unknown_q <= {b_unknown, r_unknown};
    end
  end

  assign err         = err_q;
  assign err_unknown = unknown_q;

  assign head_slot   = build_tracker_q;

`ifndef SYNTHESIS
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_retire[0] && rd_done_full[0]) && !(rd_retire[1] && rd_done_full[1]) &&
      !(wr_retire[0] && wr_done_full[0]) && !(wr_retire[1] && wr_done_full[1]));
  a_stream_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) stream_load[Crit] |-> stream_free[Crit]);
`endif

endmodule

// Answers of a target converter for a port in reset
//
// Every AR and AW that the target loads is queued under its ID until its last
// R beat or its B. While the port is down, and afterwards until nothing is
// owed, requests are taken and dropped and each queue is answered from its
// head with SLVERR, zero data on R. A made-up B waits until the target has
// handed over every W burst it owes. The room that the target loads its AR and
// AW buffers against is registered here from the same queues.
module gx_conv_tgt_answer #(
  parameter int unsigned IdWidth = 8,
  parameter int unsigned NumPortIds = 8,
  parameter int unsigned RdDepth = 32,
  parameter int unsigned WrDepth = 32
) (
  input  logic               clk,
  input  logic               rst_n,
  // port state
  input  logic               mesh_open,
  input  logic               port_up,
  input  logic               rsp_clear,
  output logic               open,
  // requests loaded by the target, with their length in network beats
  input  logic               rd_push,
  input  logic [IdWidth-1:0] rd_push_id,
  input  logic [        7:0] rd_push_len,
  input  logic               wr_push,
  input  logic [IdWidth-1:0] wr_push_id,
  input  logic [        7:0] wr_push_len,
  // the W walk queue can take one more at the end of this cycle, from registers
  input  logic               wr_stage_room,
  // room for the target, from registers
  output logic               ar_room,
  output logic               aw_room,
  // W beats taken from the target, and whether it owes more
  input  logic               w_take,
  input  logic               w_last,
  input  logic               port_lost,
  output logic               w_drop,
  input  logic               w_owed_any,
  // responses shown to the target
  input  logic               r_valid,
  input  logic               r_ready,
  input  logic [IdWidth-1:0] r_id,
  input  logic               r_last,
  input  logic               b_valid,
  input  logic               b_ready,
  input  logic [IdWidth-1:0] b_id,
  // real responses still on their way
  input  logic               real_r_valid,
  input  logic               staged_r_valid,
  input  logic               real_b_valid,
  // made-up responses
  output logic               made_r_valid,
  output logic [IdWidth-1:0] made_r_id,
  output logic               made_r_last,
  output logic               made_b_valid,
  output logic [IdWidth-1:0] made_b_id
);

  localparam int unsigned SlotWidth = $clog2(NumPortIds);
  localparam int unsigned RdUsedWidth = $clog2(RdDepth + 1);
  localparam int unsigned WrUsedWidth = $clog2(WrDepth + 1);

  logic                 answer_q;
  logic                 rd_room;
  logic                 wr_room;
  logic                 rd_take;
  logic                 wr_take;
  logic                 rd_hit;
  logic                 wr_hit;
  logic [SlotWidth-1:0] rd_slot;
  logic [SlotWidth-1:0] wr_slot;
  logic                 wr_info;
  logic [          7:0] rd_left;
  logic                 rd_first_valid;
  logic [  IdWidth-1:0] rd_first_id;
  logic                 wr_first_valid;
  logic [  IdWidth-1:0] wr_first_id;
  logic                 made_r_shown_q;
  logic [SlotWidth-1:0] made_r_slot_q;
  logic                 made_b_shown_q;
  logic [SlotWidth-1:0] made_b_slot_q;
  logic                 unused_first_high;
  logic                 unused_track;

  assign open    = mesh_open && !answer_q;
  assign rd_take = r_valid && r_ready;
  assign wr_take = b_valid && b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_q <= 1'b0;
    else if (!mesh_open) answer_q <= 1'b1;
    else if (!rd_first_valid && !wr_first_valid && !w_owed_any && !rd_push && !wr_push)
      answer_q <= 1'b0;
  end

  assign w_drop = !open && w_owed_any;

  // Reads by ID, with the beats left in the head burst
  logic [NumPortIds-1:0][7:0] rd_heads;
  logic [NumPortIds-1:0]      wr_heads;

  gx_conv_track #(
    .KeyWidth (IdWidth),
    .NumSlots (NumPortIds),
    .Cam      (1'b0),
    .Depth    (RdDepth),
    .InfoWidth(8)
  ) u_rd_track (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (1'b0),
    .push_valid (rd_push),
    .push_ready (rd_room),
    .push_key   (rd_push_id),
    .push_info  (rd_push_len),
    .look_load  (1'b1),
    .look_key   (r_id),
    .look_hit   (rd_hit),
    .look_slot  (rd_slot),
    .look_info  (rd_left),
    .head_info  (rd_heads),
    .update     (rd_take),
    .pop        (rd_take && r_last),
    .pop_pick   (rd_take && r_last),
    .update_info(rd_left - 1'b1),
    .first_valid(rd_first_valid),
    .first_key  (rd_first_id)
  );

  // Writes by ID. The queue entry carries nothing but its place.
  gx_conv_track #(
    .KeyWidth (IdWidth),
    .NumSlots (NumPortIds),
    .Cam      (1'b0),
    .Depth    (WrDepth),
    .InfoWidth(1),
    .HasInfo  (1'b0)
  ) u_wr_track (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (1'b0),
    .push_valid (wr_push),
    .push_ready (wr_room),
    .push_key   (wr_push_id),
    .push_info  (1'b0),
    .look_load  (1'b1),
    .look_key   (b_id),
    .look_hit   (wr_hit),
    .look_slot  (wr_slot),
    .look_info  (wr_info),
    .head_info  (wr_heads),
    .update     (1'b0),
    .pop        (wr_take),
    .pop_pick   (wr_take),
    .update_info(1'b0),
    .first_valid(wr_first_valid),
    .first_key  (wr_first_id)
  );

  assign unused_track = ^{rd_slot, wr_slot, wr_info, rd_heads, wr_heads};

  // Room for the target. It counts a request loaded in this cycle as if one
  // always were, and an entry freed in this cycle from the next, so that
  // neither the load nor the response lookup nor the pools' free-entry search
  // reaches these registers. A read is pushed a cycle after its load, so the
  // read room also counts the push of this cycle.
  logic [RdUsedWidth-1:0] rd_used_q;
  logic [RdUsedWidth-1:0] rd_used_next;
  logic [WrUsedWidth-1:0] wr_used_q;
  logic [WrUsedWidth-1:0] wr_used_next;
  logic                   ar_room_q;
  logic                   aw_room_q;
  logic                   takes_now;

  logic [RdUsedWidth-1:0] rd_used_kept;
  logic [WrUsedWidth-1:0] wr_used_kept;

  // The takes settle late, so they only pick the count at the end
  assign rd_used_kept = rd_used_q + RdUsedWidth'(rd_push && rd_room);
  assign wr_used_kept = wr_used_q + WrUsedWidth'(wr_push && wr_room);
  assign rd_used_next = (rd_take && r_last && rd_hit) ? rd_used_kept - 1'b1 : rd_used_kept;
  assign wr_used_next = (wr_take && wr_hit) ? wr_used_kept - 1'b1 : wr_used_kept;

  // A port in reset takes and drops, and one that is back waits for the answers
  assign takes_now = open || !port_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_used_q <= '0;
      wr_used_q <= '0;
      ar_room_q <= 1'b0;
      aw_room_q <= 1'b0;
    end else begin
      rd_used_q <= rd_used_next;
      wr_used_q <= wr_used_next;
      ar_room_q <= rd_used_q + RdUsedWidth'(rd_push) < RdUsedWidth'(RdDepth - 1) && takes_now;
      aw_room_q <= wr_used_q < WrUsedWidth'(WrDepth - 1) && wr_stage_room && takes_now;
    end
  end

  assign ar_room = ar_room_q;
  assign aw_room = aw_room_q;

  // Made-up beats, held until taken. Real responses come only from before the
  // reset, so once they are all out nothing real shows up until the answers
  // end.
  // The queue a made-up response starts from is registered, so that the
  // choice of the lowest queue does not reach the lookup. The choice is stale
  // after a push or a pop, so it waits a cycle then.
  logic [IdWidth-1:0] rd_pick_q;
  logic               rd_pick_ok_q;
  logic [IdWidth-1:0] wr_pick_q;
  logic               wr_pick_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pick_q    <= '0;
      rd_pick_ok_q <= 1'b0;
      wr_pick_q    <= '0;
      wr_pick_ok_q <= 1'b0;
    end else begin
      rd_pick_q    <= rd_first_id;
      rd_pick_ok_q <= rd_first_valid && !rd_push && !(rd_take && r_last);
      wr_pick_q    <= wr_first_id;
      wr_pick_ok_q <= wr_first_valid && !wr_push && !wr_take;
    end
  end

  assign made_r_valid = answer_q && !real_r_valid && !staged_r_valid &&
      (made_r_shown_q || (rsp_clear && rd_pick_ok_q));
  assign made_r_id = made_r_shown_q ? IdWidth'(made_r_slot_q) : rd_pick_q;
  assign made_r_last = rd_left == '0;
  assign made_b_valid = answer_q && !real_b_valid &&
      (made_b_shown_q || (rsp_clear && wr_pick_ok_q && !w_owed_any));
  assign made_b_id = made_b_shown_q ? IdWidth'(made_b_slot_q) : wr_pick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_r_shown_q <= 1'b0;
      made_b_shown_q <= 1'b0;
    end else begin
      made_r_shown_q <= made_r_valid && !r_ready;
      made_b_shown_q <= made_b_valid && !b_ready;
    end
  end

  // The queues are selected by the low ID bits, so an ID answered here is
  // below NumPortIds and its slot is all that needs holding
  always_ff @(posedge clk) begin
    made_r_slot_q <= SlotWidth'(made_r_id);
    made_b_slot_q <= SlotWidth'(made_b_id);
  end

  assign unused_first_high = ^{made_r_id >> SlotWidth, made_b_id >> SlotWidth};

`ifndef SYNTHESIS
  // Beats owed to each AW loaded, in AW order. A port reset must neither lose
  // nor add a W beat here, since beats of dropped bursts are taken and dropped
  // too. The target empties its W buffer when the port is lost, so the check
  // stops there and starts afresh once nothing is owed.
  localparam int unsigned CheckDepth = 64;

  logic w_commit;
  logic w_check_off_q;

  assign w_commit = wr_push && !w_check_off_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_check_off_q <= 1'b0;
    else if (port_lost) w_check_off_q <= 1'b1;
    else if (!w_owed_any && !wr_push) w_check_off_q <= 1'b0;
  end

  logic [CheckDepth-1:0][8:0] w_check_beats_q;
  logic [$clog2(CheckDepth):0] w_check_count_q;
  logic [$clog2(CheckDepth)-1:0] w_check_head_q;
  logic w_check_any;
  logic [8:0] w_check_left;

  assign w_check_any = w_check_count_q != '0 || w_commit;
  assign w_check_left = (w_check_count_q != '0) ? w_check_beats_q[w_check_head_q] :
      9'(wr_push_len) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_check_count_q <= '0;
      w_check_head_q  <= '0;
    end else if (port_lost || w_check_off_q) begin
      w_check_count_q <= '0;
    end else begin
      automatic logic [$clog2(CheckDepth)-1:0] tail;
      automatic logic [  $clog2(CheckDepth):0] count;
      count = w_check_count_q;
      tail  = w_check_head_q + ($clog2(CheckDepth))'(count);
      if (w_commit) begin
        w_check_beats_q[tail] <= 9'(wr_push_len) + 1'b1;
        count = count + 1'b1;
      end
      if (w_take && w_check_any) begin
        if (w_last) begin
          w_check_head_q <= w_check_head_q + 1'b1;
          count = count - 1'b1;
        end else if (w_check_count_q != '0) begin
          w_check_beats_q[w_check_head_q] <= w_check_left - 1'b1;
        end else begin
          w_check_beats_q[tail] <= w_check_left - 1'b1;
        end
      end
      w_check_count_q <= count;
    end
  end

  // verilog_format: off
  w_beat_has_aw : assert property (@(posedge clk) disable iff (!rst_n)
      w_take && !w_check_off_q && !port_lost |-> w_check_any);

  w_last_in_count : assert property (@(posedge clk) disable iff (!rst_n)
      w_take && w_check_any && !w_check_off_q && !port_lost |-> w_last == (w_check_left == 9'd1));

  // The owed count from the target agrees with the beats checked here
  w_owed_agrees : assert property (@(posedge clk) disable iff (!rst_n)
      !w_check_off_q && !port_lost |-> w_owed_any == (w_check_count_q != '0));

  w_check_room : assert property (@(posedge clk) disable iff (!rst_n)
      w_check_count_q < ($clog2(CheckDepth) + 1)'(CheckDepth));

  made_r_owed : assert property (@(posedge clk) disable iff (!rst_n)
      made_r_valid |-> rd_hit);

  made_b_owed : assert property (@(posedge clk) disable iff (!rst_n)
      made_b_valid |-> wr_hit);

  made_r_in_slots : assert property (@(posedge clk) disable iff (!rst_n)
      made_r_valid |-> (made_r_id >> SlotWidth) == '0);

  made_b_in_slots : assert property (@(posedge clk) disable iff (!rst_n)
      made_b_valid |-> (made_b_id >> SlotWidth) == '0);

  // Every request taken finds an entry, and the counts follow the pools
  rd_push_has_room : assert property (@(posedge clk) disable iff (!rst_n)
      rd_push |-> rd_room);

  wr_push_has_room : assert property (@(posedge clk) disable iff (!rst_n)
      wr_push |-> wr_room);

  rd_used_in_range : assert property (@(posedge clk) disable iff (!rst_n)
      rd_used_q <= RdUsedWidth'(RdDepth));

  wr_used_in_range : assert property (@(posedge clk) disable iff (!rst_n)
      wr_used_q <= WrUsedWidth'(WrDepth));

  rd_room_means_entry : assert property (@(posedge clk) disable iff (!rst_n)
      ar_room |-> rd_room);

  wr_room_means_entry : assert property (@(posedge clk) disable iff (!rst_n)
      aw_room |-> wr_room);

  // Nothing is queued while the counts say empty
  rd_empty_agrees : assert property (@(posedge clk) disable iff (!rst_n)
      rd_used_q == '0 |-> !rd_first_valid);

  wr_empty_agrees : assert property (@(posedge clk) disable iff (!rst_n)
      wr_used_q == '0 |-> !wr_first_valid);
  // verilog_format: on
`endif

endmodule

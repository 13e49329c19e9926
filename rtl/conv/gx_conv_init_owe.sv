// Port side of an initiator converter through a mesh reset
//
// We track every read and write the manager has handed over, per ID and in
// order, with the beats each read still owes and the W beats each write still
// expects. When the mesh goes down, AR and AW stay refused, owed W beats are
// taken and dropped, and every outstanding transaction is completed here: R
// beats with zero data and SLVERR, then one SLVERR BRESP per write once its W
// beats are in. Responses already presented finish first, and the port takes
// new requests again once the mesh is back and nothing is owed. With Capture
// set (mesh-clock port) presented responses are held here.
module gx_conv_init_owe #(
  parameter int unsigned IdWidth = 8,
  parameter int unsigned DataWidth = 64,
  parameter int unsigned NumIds = 16,
  parameter int unsigned ReadDepth = 64,
  parameter int unsigned WriteDepth = 64,
  parameter int unsigned OwedDepth = 8,
  parameter bit Capture = 1'b0
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 mesh_down,
  // manager
  input  logic                 aw_valid,
  output logic                 aw_ready,
  input  logic [  IdWidth-1:0] aw_id,
  input  logic [          7:0] aw_len,
  input  logic                 w_valid,
  output logic                 w_ready,
  input  logic                 ar_valid,
  output logic                 ar_ready,
  input  logic [  IdWidth-1:0] ar_id,
  input  logic [          7:0] ar_len,
  output logic                 r_valid,
  input  logic                 r_ready,
  output logic [  IdWidth-1:0] r_id,
  output logic [DataWidth-1:0] r_data,
  output logic [          1:0] r_resp,
  output logic                 r_last,
  output logic                 b_valid,
  input  logic                 b_ready,
  output logic [  IdWidth-1:0] b_id,
  output logic [          1:0] b_resp,
  // mesh side
  output logic                 up_aw_valid,
  input  logic                 up_aw_ready,
  output logic                 up_w_valid,
  input  logic                 up_w_ready,
  output logic                 up_ar_valid,
  input  logic                 up_ar_ready,
  input  logic                 up_r_valid,
  output logic                 up_r_ready,
  input  logic [  IdWidth-1:0] up_r_id,
  input  logic [DataWidth-1:0] up_r_data,
  input  logic [          1:0] up_r_resp,
  input  logic                 up_r_last,
  input  logic                 up_b_valid,
  output logic                 up_b_ready,
  input  logic [  IdWidth-1:0] up_b_id,
  input  logic [          1:0] up_b_resp
);

  localparam int unsigned CountWidth = 9;
  localparam int unsigned SlotWidth = $clog2(NumIds);
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef logic [CountWidth-1:0] count_t;

  logic complete_q;
  logic live_q;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic r_fire;
  logic b_fire;

  assign aw_fire = aw_valid && aw_ready;
  assign w_fire  = w_valid && w_ready;
  assign ar_fire = ar_valid && ar_ready;
  assign r_fire  = r_valid && r_ready;
  assign b_fire  = b_valid && b_ready;

  // Outstanding reads, with the beats each one still owes
  logic                   rd_push_ready;
  logic                   rd_hit;
  count_t                 rd_left;
  logic                   rd_first_valid;
  logic   [  IdWidth-1:0] rd_first_id;
  logic   [SlotWidth-1:0] rd_slot;
  count_t [   NumIds-1:0] rd_heads;
  logic                   unused_heads;

  assign unused_heads = ^rd_heads;

  gx_conv_track #(
    .KeyWidth (IdWidth),
    .NumSlots (NumIds),
    .Cam      (1'b1),
    .Depth    (ReadDepth),
    .InfoWidth(CountWidth)
  ) u_reads (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (1'b0),
    .push_valid (ar_fire),
    .push_ready (rd_push_ready),
    .push_key   (ar_id),
    .push_info  (count_t'(ar_len) + 1'b1),
    .look_key   (r_id),
    .look_hit   (rd_hit),
    .look_slot  (rd_slot),
    .look_info  (rd_left),
    .head_info  (rd_heads),
    .update     (r_fire),
    .pop        (r_fire && r_last),
    .update_info(rd_left - 1'b1),
    .first_valid(rd_first_valid),
    .first_key  (rd_first_id)
  );

  // Outstanding writes, counted per ID since their completions carry nothing else
  localparam int unsigned WrCountWidth = $clog2(WriteDepth + 1);

  typedef logic [WrCountWidth-1:0] wr_count_t;

  logic      [ NumIds-1:0]              wr_used_q;
  logic      [ NumIds-1:0][IdWidth-1:0] wr_key_q;
  wr_count_t [ NumIds-1:0]              wr_count_q;
  wr_count_t                            wr_total_q;
  logic                                 wr_push_ready;
  logic                                 wr_hit;
  logic                                 wr_push_hit;
  logic                                 wr_new_ok;
  logic                                 wr_first_valid;
  logic      [IdWidth-1:0]              wr_first_id;
  logic                                 wr_done;
  logic      [ NumIds-1:0]              b_match;
  logic      [ NumIds-1:0]              aw_match;
  logic      [ NumIds-1:0]              free_slots;
  logic      [ NumIds-1:0]              aw_onehot;

  // Slots are matched one-hot, so that each count updates from its own match
  // and no encoded slot number lies on the path from the port
  always_comb begin
    wr_first_valid = 1'b0;
    wr_first_id    = '0;
    for (int s = NumIds - 1; s >= 0; s--) begin
      b_match[s]  = wr_used_q[s] && wr_key_q[s] == b_id;
      aw_match[s] = wr_used_q[s] && wr_key_q[s] == aw_id;
      if (wr_used_q[s]) begin
        wr_first_valid = 1'b1;
        wr_first_id    = wr_key_q[s];
      end
    end
  end

  assign free_slots    = ~wr_used_q;
  assign wr_hit        = |b_match;
  assign wr_push_hit   = |aw_match;
  assign wr_new_ok     = |free_slots;
  assign wr_push_ready = wr_total_q != wr_count_t'(WriteDepth) && (wr_push_hit || wr_new_ok);
  assign wr_done       = b_fire && wr_hit;
  assign aw_onehot     = wr_push_hit ? aw_match : free_slots & (~free_slots + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_used_q  <= '0;
      wr_key_q   <= '0;
      wr_count_q <= '0;
      wr_total_q <= '0;
    end else begin
      wr_total_q <= wr_total_q + wr_count_t'(aw_fire) - wr_count_t'(wr_done);
      for (int s = 0; s < NumIds; s++) begin
        if (aw_fire && aw_onehot[s]) begin
          wr_used_q[s] <= 1'b1;
          wr_key_q[s]  <= aw_id;
          if (!(b_fire && b_match[s])) wr_count_q[s] <= wr_count_q[s] + 1'b1;
        end else if (b_fire && b_match[s]) begin
          wr_count_q[s] <= wr_count_q[s] - 1'b1;
          if (wr_count_q[s] == wr_count_t'(1)) wr_used_q[s] <= 1'b0;
        end
      end
    end
  end

  logic unused_track;
  assign unused_track = ^{rd_hit, rd_slot};

  // W beats still expected, per accepted AW in order
  logic   owed_empty;
  logic   owed_full;
  count_t owed_head;
  logic   unused_owed;

  gx_conv_owed #(
    .Depth     (OwedDepth),
    .CountWidth(CountWidth)
  ) u_owed (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (aw_fire),
    .push_len (aw_len),
    .beat     (w_fire),
    .empty    (owed_empty),
    .full     (owed_full),
    .head     (owed_head),
    .head_last(unused_owed)
  );

  logic unused_owed_head;
  assign unused_owed_head = ^owed_head;

  // Completion mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= 1'b1;
      live_q     <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (mesh_down) begin
        complete_q <= 1'b1;
      end else if (!rd_first_valid && !wr_first_valid && owed_empty && !r_valid && !b_valid) begin
        complete_q <= 1'b0;
      end
    end
  end

  // Requests, refused while completing. W is taken only for accepted AWs.
  assign up_ar_valid = ar_valid && !complete_q && rd_push_ready;
  assign ar_ready    = up_ar_ready && !complete_q && rd_push_ready;
  assign up_aw_valid = aw_valid && !complete_q && wr_push_ready && !owed_full;
  assign aw_ready    = up_aw_ready && !complete_q && wr_push_ready && !owed_full;
  assign up_w_valid  = w_valid && !owed_empty && !complete_q;
  assign w_ready     = !owed_empty && (complete_q || up_w_ready);

  // Presented responses
  logic                 r_shown_q;
  logic                 b_shown_q;
  logic                 r_open_q;
  logic [  IdWidth-1:0] r_open_id_q;
  logic [  IdWidth-1:0] r_id_hold_q;
  logic [DataWidth-1:0] r_data_hold_q;
  logic [          1:0] r_resp_hold_q;
  logic                 r_last_hold_q;
  logic [  IdWidth-1:0] b_id_hold_q;
  logic [          1:0] b_resp_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_shown_q   <= 1'b0;
      b_shown_q   <= 1'b0;
      r_open_q    <= 1'b0;
      r_open_id_q <= '0;
    end else begin
      r_shown_q <= r_valid && !r_ready;
      b_shown_q <= b_valid && !b_ready;
      if (r_fire) begin
        r_open_q    <= !r_last;
        r_open_id_q <= r_id;
      end
    end
  end

  // The presented response is the one the mesh side presents, which a held
  // copy stops being once the mesh goes down
  logic r_is_up_q;
  logic b_is_up_q;
  logic r_up_now;
  logic b_up_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_is_up_q <= 1'b0;
      b_is_up_q <= 1'b0;
    end else begin
      r_is_up_q <= r_up_now && !r_ready && !(Capture && mesh_down);
      b_is_up_q <= b_up_now && !b_ready && !(Capture && mesh_down);
    end
  end

  if (Capture) begin : g_capture
    always_ff @(posedge clk) begin
      r_id_hold_q   <= r_id;
      r_data_hold_q <= r_data;
      r_resp_hold_q <= r_resp;
      r_last_hold_q <= r_last;
      b_id_hold_q   <= b_id;
      b_resp_hold_q <= b_resp;
    end
  end else begin : g_no_capture
    assign r_id_hold_q   = '0;
    assign r_data_hold_q = '0;
    assign r_resp_hold_q = '0;
    assign r_last_hold_q = 1'b0;
    assign b_id_hold_q   = '0;
    assign b_resp_hold_q = '0;
  end

  // R: a held beat, then the mesh side, then made-up beats while completing.
  // A burst already started at the port is finished before another one.
  logic r_from_hold;
  logic r_from_up;
  logic r_make;

  assign r_from_hold = Capture && r_shown_q;
  assign r_from_up   = !r_from_hold && up_r_valid;
  assign r_make      = !r_from_hold && !up_r_valid && complete_q && (r_open_q || rd_first_valid);
  assign r_valid     = live_q && (r_from_hold || r_from_up || r_make);
  assign r_up_now    = r_from_up || (r_from_hold && r_is_up_q);
  assign up_r_ready  = r_fire && r_up_now;

  always_comb begin
    r_id   = up_r_id;
    r_data = up_r_data;
    r_resp = up_r_resp;
    r_last = up_r_last;
    if (r_from_hold) begin
      r_id   = r_id_hold_q;
      r_data = r_data_hold_q;
      r_resp = r_resp_hold_q;
      r_last = r_last_hold_q;
    end else if (r_make) begin
      r_id   = r_open_q ? r_open_id_q : rd_first_id;
      r_data = '0;
      r_resp = RespSlverr;
      r_last = rd_left == count_t'(1);
    end
  end

  // B, made up only once every owed W beat is in
  logic b_from_hold;
  logic b_from_up;
  logic b_make;

  assign b_from_hold = Capture && b_shown_q;
  assign b_from_up   = !b_from_hold && up_b_valid;
  assign b_make      = !b_from_hold && !up_b_valid && complete_q && owed_empty && wr_first_valid;
  assign b_valid     = live_q && (b_from_hold || b_from_up || b_make);
  assign b_up_now    = b_from_up || (b_from_hold && b_is_up_q);
  assign up_b_ready  = b_fire && b_up_now;

  always_comb begin
    b_id   = up_b_id;
    b_resp = up_b_resp;
    if (b_from_hold) begin
      b_id   = b_id_hold_q;
      b_resp = b_resp_hold_q;
    end else if (b_make) begin
      b_id   = wr_first_id;
      b_resp = RespSlverr;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  w_only_for_accepted_aw : assert property (@(posedge clk) disable iff (!rst_n)
      w_ready |-> !owed_empty);

  r_beat_was_owed : assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> rd_hit && (r_last == (rd_left == count_t'(1))));

  b_was_owed : assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> wr_hit);

  write_count_matches : assert property (@(posedge clk) disable iff (!rst_n)
      wr_first_valid == (wr_total_q != '0));

  r_held : assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && !r_ready |=> r_valid && $stable({r_id, r_data, r_resp, r_last}));

  b_held : assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && !b_ready |=> b_valid && $stable({b_id, b_resp}));

  // verilog_format: on
`endif

endmodule

// Port side of an initiator converter
//
// We let AR, AW and W in from registered readies and track every read and
// write the manager has handed over, per ID and in order, with the beats each
// read still owes and the W beats each write still expects. R and B leave
// through two-entry output registers, and the trackers count a response when
// it enters them. When the mesh goes down, AR and AW stay refused, owed W
// beats are taken and dropped, and every outstanding transaction is completed
// here with SLVERR. The port takes new requests once the mesh is back and
// nothing is owed.
module gx_conv_init_owe #(
  parameter int unsigned IdWidth = 8,
  parameter int unsigned DataWidth = 64,
  parameter int unsigned NumSlots = 32,
  parameter int unsigned ReadDepth = 64,
  parameter int unsigned WriteDepth = 64,
  parameter int unsigned OwedDepth = 8
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 mesh_down,
  // room behind the port in the next cycle, and the initiator's hold
  input  logic                 ar_room,
  input  logic                 aw_room,
  input  logic                 w_room,
  input  logic                 hold,
  // registered leave to handshake in this cycle
  output logic                 ar_ok,
  output logic                 aw_ok,
  output logic                 w_ok,
  output logic                 completing,
  // handshakes at the port
  input  logic                 ar_fire,
  input  logic [  IdWidth-1:0] ar_id,
  input  logic [          7:0] ar_len,
  input  logic                 aw_fire,
  input  logic [  IdWidth-1:0] aw_id,
  input  logic [          7:0] aw_len,
  input  logic                 w_fire,
  // responses at the port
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
  // responses from the mesh side
  input  logic                 up_r_valid,
  output logic                 up_r_ready,
  output logic                 up_r_room_next,
  input  logic [  IdWidth-1:0] up_r_id,
  input  logic [DataWidth-1:0] up_r_data,
  input  logic [          1:0] up_r_resp,
  input  logic                 up_r_last,
  input  logic                 up_b_valid,
  output logic                 up_b_ready,
  output logic                 up_b_room_next,
  input  logic [  IdWidth-1:0] up_b_id,
  input  logic [          1:0] up_b_resp
);

  localparam int unsigned CountWidth = 9;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned RdCountWidth = $clog2(ReadDepth + 1);
  localparam int unsigned WrCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned OwedWidth = $clog2(OwedDepth + 1);
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [RdCountWidth-1:0] rd_count_t;
  typedef logic [WrCountWidth-1:0] wr_count_t;
  typedef logic [OwedWidth-1:0] owed_count_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } r_beat_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
  } b_beat_t;

  // Requests taken at the port wait one cycle in a register before they
  // reach the trackers, because a tracker push compares the ID with every
  // slot and that must not start from a port input
  logic               ar_pend_q;
  logic [IdWidth-1:0] ar_pend_id_q;
  logic [        7:0] ar_pend_len_q;
  logic               aw_pend_q;
  logic [IdWidth-1:0] aw_pend_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pend_q     <= 1'b0;
      ar_pend_id_q  <= '0;
      ar_pend_len_q <= '0;
      aw_pend_q     <= 1'b0;
      aw_pend_id_q  <= '0;
    end else begin
      ar_pend_q <= ar_fire;
      aw_pend_q <= aw_fire;
      if (ar_fire) begin
        ar_pend_id_q  <= ar_id;
        ar_pend_len_q <= ar_len;
      end
      if (aw_fire) aw_pend_id_q <= aw_id;
    end
  end

  // Outstanding reads, with the beats each one still owes
  logic                      rd_push_ready;
  logic                      rd_hit;
  count_t                    rd_left;
  logic                      rd_first_valid;
  logic      [  IdWidth-1:0] rd_first_id;
  logic      [SlotWidth-1:0] rd_slot;
  count_t    [ NumSlots-1:0] rd_heads;
  logic      [  IdWidth-1:0] r_push_id;
  logic                      r_push;
  logic                      r_push_last;
  rd_count_t                 rd_count_q;
  logic                      r_upd_q;
  logic                      r_upd_last_q;
  logic      [  IdWidth-1:0] make_id_q;
  logic      [  IdWidth-1:0] look_id;

  // A beat that enters the R output register looks its queue up in that
  // cycle and is counted one cycle later from the registered lookup, so that
  // the count update does not wait for the ID comparison.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_upd_q      <= 1'b0;
      r_upd_last_q <= 1'b0;
    end else begin
      r_upd_q <= r_push;
      if (r_push) r_upd_last_q <= r_push_last;
    end
  end

  gx_conv_track #(
    .KeyWidth (IdWidth),
    .NumSlots (NumSlots),
    .Cam      (1'b1),
    .Depth    (ReadDepth),
    .InfoWidth(CountWidth),
    .LookStage(1'b1)
  ) u_reads (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (1'b0),
    .push_valid (ar_pend_q),
    .push_ready (rd_push_ready),
    .push_key   (ar_pend_id_q),
    .push_info  (count_t'(ar_pend_len_q) + 1'b1),
    .look_load  (1'b1),
    .look_key   (look_id),
    .look_hit   (rd_hit),
    .look_slot  (rd_slot),
    .look_info  (rd_left),
    .head_info  (rd_heads),
    .update     (r_upd_q),
    .pop        (r_upd_q && r_upd_last_q),
    .pop_pick   (r_upd_q && r_upd_last_q),
    .update_info(rd_left - 1'b1),
    .first_valid(rd_first_valid),
    .first_key  (rd_first_id)
  );

  logic unused_reads;
  assign unused_reads = ^{rd_slot, rd_heads, rd_push_ready};

  // Reads counted from the handshake, so the pending one is included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_count_q <= '0;
    else rd_count_q <= rd_count_q + rd_count_t'(ar_fire) - rd_count_t'(r_push && r_push_last);
  end

  // Outstanding writes, counted per ID since their completions carry nothing else
  logic      [NumSlots-1:0]              wr_used_q;
  logic      [NumSlots-1:0][IdWidth-1:0] wr_key_q;
  wr_count_t [NumSlots-1:0]              wr_count_q;
  wr_count_t                             wr_total_q;
  logic                                  wr_push_ready;
  logic                                  wr_hit;
  logic                                  wr_push_hit;
  logic                                  wr_new_ok;
  logic                                  wr_first_valid;
  logic      [ IdWidth-1:0]              wr_first_id;
  logic                                  wr_done;
  logic      [ IdWidth-1:0]              b_push_id;
  logic                                  b_push;
  logic                                  b_upd_q;
  logic      [ IdWidth-1:0]              b_upd_id_q;

  // A B is counted one cycle after it enters the B output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_upd_q    <= 1'b0;
      b_upd_id_q <= '0;
    end else begin
      b_upd_q <= b_push;
      if (b_push) b_upd_id_q <= b_push_id;
    end
  end
  logic [NumSlots-1:0] b_match;
  logic [NumSlots-1:0] aw_match;
  logic [NumSlots-1:0] free_slots;
  logic [NumSlots-1:0] aw_onehot;

  // Slots are matched one-hot, so that each count updates from its own match
  always_comb begin
    wr_first_valid = 1'b0;
    wr_first_id    = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      b_match[s]  = wr_used_q[s] && wr_key_q[s] == b_upd_id_q;
      aw_match[s] = wr_used_q[s] && wr_key_q[s] == aw_pend_id_q;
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
  assign wr_done       = b_upd_q && wr_hit;
  assign aw_onehot     = wr_push_hit ? aw_match : free_slots & (~free_slots + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_used_q  <= '0;
      wr_key_q   <= '0;
      wr_count_q <= '0;
      wr_total_q <= '0;
    end else begin
      wr_total_q <= wr_total_q + wr_count_t'(aw_pend_q) - wr_count_t'(wr_done);
      for (int s = 0; s < NumSlots; s++) begin
        if (aw_pend_q && aw_onehot[s]) begin
          wr_used_q[s] <= 1'b1;
          wr_key_q[s]  <= aw_pend_id_q;
          if (!(wr_done && b_match[s])) wr_count_q[s] <= wr_count_q[s] + 1'b1;
        end else if (wr_done && b_match[s]) begin
          wr_count_q[s] <= wr_count_q[s] - 1'b1;
          if (wr_count_q[s] == wr_count_t'(1)) wr_used_q[s] <= 1'b0;
        end
      end
    end
  end

  // W beats still expected, per AW in order, pushed at the AW handshake
  logic        owed_empty;
  logic        owed_full;
  count_t      owed_head;
  logic        owed_last;
  owed_count_t owed_count_q;
  logic        owed_pop;
  logic        unused_owed;

  assign unused_owed = ^{owed_head, owed_full};
  assign owed_pop    = w_fire && owed_last;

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
    .head_last(owed_last)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed_count_q <= '0;
    else owed_count_q <= owed_count_q + owed_count_t'(aw_fire) - owed_count_t'(owed_pop);
  end

  // Response output registers, declared here for the completion check
  logic r_head_valid_q;
  logic r_tail_valid_q;
  logic b_head_valid_q;
  logic b_tail_valid_q;
  logic r_open_q;

  // Completion mode
  logic complete_q;
  logic complete_d;
  logic settled;

  assign settled = rd_count_q == '0 && wr_total_q == '0 && !aw_pend_q && owed_empty && !r_upd_q &&
      !r_head_valid_q && !r_tail_valid_q && !b_head_valid_q && !b_tail_valid_q;

  always_comb begin
    complete_d = complete_q;
    if (mesh_down) complete_d = 1'b1;
    else if (settled) complete_d = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) complete_q <= 1'b1;
    else complete_q <= complete_d;
  end

  assign completing = complete_q;

  // Leave for the next cycle. A handshake is assumed in every cycle with leave,
  // so the counts below never overrun even though the port's valids are not
  // looked at. W is taken only for accepted AWs, and dropped while completing.
  logic ar_ok_q;
  logic aw_ok_q;
  logic w_ok_q;
  logic rd_room;
  logic wr_room;
  logic owed_room;
  logic w_owed_next;

  assign rd_room = 32'(rd_count_q) + 32'(ar_ok_q) + 1 <= ReadDepth;
  assign wr_room = 32'(wr_total_q) + 32'(aw_pend_q) + 32'(aw_ok_q) + 1 <= WriteDepth;
  assign owed_room = 32'(owed_count_q) + 32'(aw_ok_q) + 1 <= OwedDepth;
  assign w_owed_next = aw_fire || owed_count_q > owed_count_t'(1) ||
      (owed_count_q == owed_count_t'(1) && !(w_ok_q && owed_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ok_q <= 1'b0;
      aw_ok_q <= 1'b0;
      w_ok_q  <= 1'b0;
    end else begin
      ar_ok_q <= !complete_d && !hold && ar_room && rd_room;
      aw_ok_q <= !complete_d && !hold && aw_room && wr_room && owed_room;
      w_ok_q  <= w_owed_next && (complete_d || w_room);
    end
  end

  assign ar_ok = ar_ok_q;
  assign aw_ok = aw_ok_q;
  assign w_ok  = w_ok_q;

  // R output register of two entries. The head is what the port presents.
  // Beats entered while completing, and a beat behind the head when the mesh
  // goes down, become made-up beats with zero data and SLVERR.
  r_beat_t               r_head_q;
  r_beat_t               r_tail_q;
  r_beat_t               r_tail;
  r_beat_t               r_new;
  logic                  r_room_q;
  logic                  r_pop;
  logic                  r_from_up;
  logic                  r_make;
  logic                  r_made;
  logic    [IdWidth-1:0] r_open_id_q;

  // The ID of a made-up beat is registered, so the lookup never starts from
  // the tracker's search for its first queue. It is stale until the queue
  // has counted the beat before, so it is only looked up (probed) two cycles
  // after a beat, and the beat is made in the cycle after the probe from the
  // count found. That makes at most one beat every fourth cycle.
  logic                  make_ok_q;
  logic                  probe_q;
  logic    [IdWidth-1:0] look_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      make_ok_q <= 1'b0;
      make_id_q <= '0;
      probe_q   <= 1'b0;
      look_id_q <= '0;
    end else begin
      make_ok_q <= !r_push && !r_upd_q && (r_open_q || rd_first_valid);
      make_id_q <= r_open_q ? r_open_id_q : rd_first_id;
      probe_q   <= make_ok_q && !up_r_valid && !r_push;
      look_id_q <= look_id;
    end
  end

  // A probe that did not lead to a beat is repeated with the same ID
  assign look_id     = up_r_valid ? up_r_id : probe_q ? look_id_q : make_id_q;
  assign r_from_up   = up_r_valid;
  assign r_make      = !up_r_valid && complete_q && probe_q && rd_hit;
  assign r_push      = r_room_q && (r_from_up || r_make);
  assign up_r_ready  = r_room_q;
  assign r_made      = complete_q || mesh_down || r_make;
  assign r_push_id   = r_from_up ? up_r_id : look_id_q;
  assign r_push_last = r_from_up ? up_r_last : rd_left == count_t'(1);
  assign r_pop       = r_head_valid_q && r_ready;

  always_comb begin
    r_new.id   = r_push_id;
    r_new.last = r_push_last;
    r_new.data = r_made ? '0 : up_r_data;
    r_new.resp = r_made ? RespSlverr : up_r_resp;
    r_tail     = r_tail_q;
    if (mesh_down) begin
      r_tail.data = '0;
      r_tail.resp = RespSlverr;
    end
  end

  // A mesh-clock converter keeps a copy of the room register on the mesh side
  assign up_r_room_next = 32'(r_head_valid_q) + 32'(r_tail_valid_q) + 32'(r_push) - 32'(r_pop) <= 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_head_valid_q <= 1'b0;
      r_tail_valid_q <= 1'b0;
      r_room_q       <= 1'b0;
      r_open_q       <= 1'b0;
      r_open_id_q    <= '0;
    end else begin
      if (r_pop) begin
        r_head_valid_q <= r_tail_valid_q || r_push;
        r_tail_valid_q <= r_tail_valid_q && r_push;
      end else if (r_push) begin
        r_head_valid_q <= 1'b1;
        r_tail_valid_q <= r_head_valid_q;
      end
      r_room_q <= up_r_room_next;
      if (r_push) begin
        r_open_q    <= !r_push_last;
        r_open_id_q <= r_push_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_pop) begin
      r_head_q <= r_tail_valid_q ? r_tail : r_new;
      if (r_tail_valid_q) r_tail_q <= r_new;
    end else begin
      if (r_push && !r_head_valid_q) r_head_q <= r_new;
      if (r_push && r_head_valid_q) r_tail_q <= r_new;
      else r_tail_q <= r_tail;
    end
  end

  assign r_valid = r_head_valid_q;
  assign r_id    = r_head_q.id;
  assign r_data  = r_head_q.data;
  assign r_resp  = r_head_q.resp;
  assign r_last  = r_head_q.last;

  // B output register, made up only once every owed W beat is in
  b_beat_t               b_head_q;
  b_beat_t               b_tail_q;
  b_beat_t               b_tail;
  b_beat_t               b_new;
  logic                  b_room_q;
  logic                  b_pop;
  logic                  b_from_up;
  logic                  b_make;
  logic                  b_made;

  // A made-up B takes its ID from a register too
  logic                  b_make_ok_q;
  logic    [IdWidth-1:0] b_make_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_make_ok_q <= 1'b0;
      b_make_id_q <= '0;
    end else begin
      b_make_ok_q <= !b_push && !b_upd_q && wr_first_valid;
      b_make_id_q <= wr_first_id;
    end
  end

  assign b_from_up = up_b_valid;
  assign b_make = !up_b_valid && complete_q && owed_empty && !aw_pend_q && b_make_ok_q && !b_upd_q;
  assign b_push = b_room_q && (b_from_up || b_make);
  assign up_b_ready = b_room_q;
  assign b_made = complete_q || mesh_down || b_make;
  assign b_push_id = b_from_up ? up_b_id : b_make_id_q;
  assign b_pop = b_head_valid_q && b_ready;

  always_comb begin
    b_new.id   = b_push_id;
    b_new.resp = b_made ? RespSlverr : up_b_resp;
    b_tail     = b_tail_q;
    if (mesh_down) b_tail.resp = RespSlverr;
  end

  assign up_b_room_next = 32'(b_head_valid_q) + 32'(b_tail_valid_q) + 32'(b_push) - 32'(b_pop) <= 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_head_valid_q <= 1'b0;
      b_tail_valid_q <= 1'b0;
      b_room_q       <= 1'b0;
    end else begin
      if (b_pop) begin
        b_head_valid_q <= b_tail_valid_q || b_push;
        b_tail_valid_q <= b_tail_valid_q && b_push;
      end else if (b_push) begin
        b_head_valid_q <= 1'b1;
        b_tail_valid_q <= b_head_valid_q;
      end
      b_room_q <= up_b_room_next;
    end
  end

  always_ff @(posedge clk) begin
    if (b_pop) begin
      b_head_q <= b_tail_valid_q ? b_tail : b_new;
      if (b_tail_valid_q) b_tail_q <= b_new;
    end else begin
      if (b_push && !b_head_valid_q) b_head_q <= b_new;
      if (b_push && b_head_valid_q) b_tail_q <= b_new;
      else b_tail_q <= b_tail;
    end
  end

  assign b_valid = b_head_valid_q;
  assign b_id    = b_head_q.id;
  assign b_resp  = b_head_q.resp;

`ifndef SYNTHESIS
  // verilog_format: off
  ar_only_with_leave : assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> ar_ok_q);

  aw_only_with_leave : assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> aw_ok_q);

  w_only_for_accepted_aw : assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> w_ok_q && !owed_empty);

  read_tracked : assert property (@(posedge clk) disable iff (!rst_n)
      ar_pend_q |-> rd_push_ready);

  write_tracked : assert property (@(posedge clk) disable iff (!rst_n)
      aw_pend_q |-> wr_push_ready);

  r_beat_was_owed : assert property (@(posedge clk) disable iff (!rst_n)
      r_upd_q |-> rd_hit && (r_upd_last_q == (rd_left == count_t'(1))));

  b_was_owed : assert property (@(posedge clk) disable iff (!rst_n)
      b_upd_q |-> wr_hit);

  write_count_matches : assert property (@(posedge clk) disable iff (!rst_n)
      wr_first_valid == (wr_total_q != '0));

  owed_count_matches : assert property (@(posedge clk) disable iff (!rst_n)
      owed_empty == (owed_count_q == '0));

  r_tail_behind_head : assert property (@(posedge clk) disable iff (!rst_n)
      r_tail_valid_q |-> r_head_valid_q);

  b_tail_behind_head : assert property (@(posedge clk) disable iff (!rst_n)
      b_tail_valid_q |-> b_head_valid_q);

  r_push_with_room : assert property (@(posedge clk) disable iff (!rst_n)
      r_push |-> !r_tail_valid_q || r_pop);

  b_push_with_room : assert property (@(posedge clk) disable iff (!rst_n)
      b_push |-> !b_tail_valid_q || b_pop);

  r_held : assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && !r_ready |=> r_valid && $stable({r_id, r_data, r_resp, r_last}));

  b_held : assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && !b_ready |=> b_valid && $stable({b_id, b_resp}));
  // verilog_format: on
`endif

endmodule

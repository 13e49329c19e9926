// Write burst sequencer of the initiator
//
// Accepted AWs wait in a short queue with their decode, so that AWREADY is the
// queue's own room. The sequencer takes them in order once the front's ID has
// a local ID, requests one write tag per burst and cuts the burst into pieces
// for the W intake. An unmapped burst is handed over as one
// drop entry, and its DECERR tag is requested only once the intake has dropped
// all its beats, which keeps the write tags of every ID in AW order.
module gx_init_wseq
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0,
  localparam int unsigned IdWidth = Cfg.AxiIdWidth
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            run,
  // AW channel
  input  logic                            aw_valid,
  output logic                            aw_ready,
  input  logic       [       IdWidth-1:0] aw_id,
  output logic                            queue_busy,
  input  logic       [     AddrWidth-1:0] aw_addr,
  input  logic       [               7:0] aw_len,
  input  logic       [               2:0] aw_size,
  input  logic       [               1:0] aw_burst,
  input  logic       [               3:0] aw_cache,
  input  logic       [               2:0] aw_prot,
  input  logic       [               3:0] aw_qos,
  input  logic                            aw_crit,
  input  gx_region_t [Cfg.NumRegions-1:0] regions,
  // ID map, looked up for the queue front
  output logic       [       IdWidth-1:0] id_lookup,
  output logic                            id_lookup_crit,
  input  logic                            id_ok,
  input  logic       [  LocalIdWidth-1:0] id_local,
  output logic                            id_accept,
  // unmapped burst event
  input  logic                            err_ready,
  output logic                            err_valid,
  output logic                            err_crit,
  output logic       [     AddrWidth-1:0] err_addr,
  // reorder buffer write tags
  output logic                            wr_req_valid,
  input  logic                            wr_req_ready,
  output logic       [  LocalIdWidth-1:0] wr_req_id,
  output logic                            wr_req_crit,
  output logic                            wr_req_decerr,
  input  logic       [      TagWidth-1:0] wr_req_tag,
  // pieces to the W intake
  output logic                            piece_valid,
  input  logic                            piece_ready,
  output gx_head_t                        piece_head,
  output logic                            piece_drop,
  output logic       [               9:0] piece_drop_beats_m1,
  input  logic                            drop_done
);

  localparam int unsigned FlitBytesLog = $clog2(Cfg.FlitWidth / 8);
  localparam int unsigned StateWidth = AddrWidth + 45;
  localparam int unsigned AwDepth = 2;
  localparam int unsigned PieceDepth = 2;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic                 crit;
    logic                 decerr;
    gx_coord_t            dst_x;
    gx_coord_t            dst_y;
    gx_port_e             port;
    logic                 fits_target;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } aw_entry_t;

  typedef struct packed {
    logic [LocalIdWidth-1:0] local_id;
    logic                    crit;
    logic                    decerr;
    gx_coord_t               dst_x;
    gx_coord_t               dst_y;
    gx_port_e                port;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
  } burst_t;

  typedef struct packed {
    gx_head_t   head;
    logic       drop;
    logic [9:0] drop_beats_m1;
  } piece_t;

  localparam int unsigned AwEntryWidth = $bits(aw_entry_t);
  localparam int unsigned PieceWidth = $bits(piece_t);

  // AW decode and queue
  logic                                 hit;
  gx_coord_t                            dst_x;
  gx_coord_t                            dst_y;
  gx_port_e                             port;
  logic      [                     2:0] tgt_bytes_log;
  aw_entry_t                            aw_entry;
  logic                                 aw_push;
  logic                                 aw_full;
  logic                                 aw_front_valid;
  aw_entry_t                            aw_front;
  logic                                 aw_pop;
  logic      [   $clog2(AwDepth+1)-1:0] aw_count;

  // Sequencer
  logic                                 busy_q;
  burst_t                               seq_q;
  logic      [          StateWidth-1:0] state_q;
  logic                                 tag_held_q;
  logic      [            TagWidth-1:0] tag_q;
  logic                                 drop_sent_q;
  logic                                 drop_done_q;
  logic      [          StateWidth-1:0] init_state;
  logic      [          StateWidth-1:0] next_state;
  logic      [           AddrWidth-1:0] piece_addr;
  logic      [                     3:0] piece_beats_m1;
  logic      [                     2:0] piece_size;
  logic      [                     1:0] piece_burst;
  logic                                 piece_first;
  logic                                 piece_last;
  logic      [                     9:0] total_beats_m1;
  logic                                 grant;
  logic                                 tag_now;
  logic                                 push;
  logic                                 finish;
  piece_t                               piece;
  logic                                 piece_full;
  piece_t                               piece_front;
  logic      [$clog2(PieceDepth+1)-1:0] piece_count;

  gx_init_decode #(
    .Cfg(Cfg),
    .MyX(MyX),
    .MyY(MyY)
  ) u_decode (
    .regions      (regions),
    .addr         (aw_addr),
    .hit          (hit),
    .dst_x        (dst_x),
    .dst_y        (dst_y),
    .port         (port),
    .tgt_bytes_log(tgt_bytes_log)
  );

  assign aw_ready = run && !aw_full;
  assign aw_push = aw_valid && aw_ready;

  assign aw_entry = '{
      id: aw_id,
      crit: aw_crit,
      decerr: !hit,
      dst_x: dst_x,
      dst_y: dst_y,
      port: port,
      fits_target: aw_size <= tgt_bytes_log,
      addr: aw_addr,
      len: aw_len,
      size: aw_size,
      burst: aw_burst,
      cache: aw_cache,
      prot: aw_prot,
      qos: aw_qos
    };

  gx_fifo #(
    .Depth(AwDepth),
    .Width(AwEntryWidth)
  ) u_aw_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (aw_push),
    .push_data(aw_entry),
    .pop      (aw_pop),
    .valid    (aw_front_valid),
    .front    (aw_front),
    .full     (aw_full),
    .count    (aw_count)
  );

  // Initial split state of the queue front
  gx_init_split_init #(
    .FlitBytesLog(FlitBytesLog),
    .StateWidth  (StateWidth)
  ) u_split_init (
    .ax_addr    (aw_front.addr),
    .ax_len     (aw_front.len),
    .ax_size    (aw_front.size),
    .ax_burst   (aw_front.burst),
    .fits_target(aw_front.fits_target),
    .state      (init_state)
  );

  // Pieces of the burst in the sequencer
  gx_init_split #(
    .StateWidth(StateWidth)
  ) u_split (
    .state         (state_q),
    .next_state    (next_state),
    .piece_addr    (piece_addr),
    .piece_beats_m1(piece_beats_m1),
    .piece_size    (piece_size),
    .piece_burst   (piece_burst),
    .piece_first   (piece_first),
    .piece_last    (piece_last),
    .total_beats_m1(total_beats_m1)
  );

  // Write tag, one per burst, and for an unmapped burst only after its beats
  assign wr_req_valid = busy_q && (seq_q.decerr ? drop_done_q : !tag_held_q);
  assign wr_req_id = seq_q.local_id;
  assign wr_req_crit = seq_q.crit;
  assign wr_req_decerr = seq_q.decerr;
  assign grant = wr_req_valid && wr_req_ready;
  assign tag_now = tag_held_q || grant;

  assign push = busy_q && !piece_full && (seq_q.decerr ? !drop_sent_q : tag_now);
  assign finish = seq_q.decerr ? grant : push && piece_last;
  assign aw_pop = aw_front_valid && (!busy_q || finish) && id_ok && (!aw_front.decerr || err_ready);

  assign queue_busy = aw_front_valid;

  // ID and unmapped event of the burst entering the sequencer
  assign id_lookup = aw_front.id;
  assign id_lookup_crit = aw_front.crit;
  assign id_accept = aw_pop;
  assign err_valid = aw_pop && aw_front.decerr;
  assign err_crit = aw_front.crit;
  assign err_addr = aw_front.addr;

  always_comb begin
    piece                  = '0;
    piece.drop             = seq_q.decerr;
    piece.drop_beats_m1    = total_beats_m1;
    piece.head.addr        = piece_addr;
    piece.head.size        = piece_size;
    piece.head.burst       = piece_burst;
    piece.head.cache       = seq_q.cache;
    piece.head.prot        = seq_q.prot;
    piece.head.qos         = seq_q.qos;
    piece.head.split_first = piece_first;
    piece.head.split_last  = piece_last;
    piece.head.beats_m1    = piece_beats_m1;
    piece.head.tag         = tag_held_q ? tag_q : wr_req_tag;
    piece.head.local_id    = seq_q.local_id;
    piece.head.crit        = seq_q.crit;
    piece.head.msg         = MsgWriteReq;
    piece.head.src_x       = gx_coord_t'(MyX);
    piece.head.src_y       = gx_coord_t'(MyY);
    piece.head.dst_x       = seq_q.dst_x;
    piece.head.dst_y       = seq_q.dst_y;
    piece.head.port        = seq_q.port;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      tag_held_q  <= 1'b0;
      drop_sent_q <= 1'b0;
      drop_done_q <= 1'b0;
    end else if (aw_pop) begin
      busy_q      <= 1'b1;
      tag_held_q  <= 1'b0;
      drop_sent_q <= 1'b0;
      drop_done_q <= 1'b0;
    end else if (finish) begin
      busy_q <= 1'b0;
    end else begin
      if (grant) tag_held_q <= 1'b1;
      if (push && seq_q.decerr) drop_sent_q <= 1'b1;
      if (drop_done) drop_done_q <= 1'b1;
    end
  end

  // The sequencer registers take the queue front whenever they are free or
  // about to be, whether or not it is popped, so the ID lookup behind the pop
  // reaches only the control bits
  always_ff @(posedge clk) begin
    if (!busy_q || finish) begin
      seq_q <= '{
        local_id: id_local,
        crit: aw_front.crit,
        decerr: aw_front.decerr,
        dst_x: aw_front.dst_x,
        dst_y: aw_front.dst_y,
        port: aw_front.port,
        cache: aw_front.cache,
        prot: aw_front.prot,
        qos: aw_front.qos
      };
      state_q <= init_state;
    end else if (push && !seq_q.decerr) begin
      state_q <= next_state;
    end
    if (grant) tag_q <= wr_req_tag;
  end

  gx_fifo #(
    .Depth(PieceDepth),
    .Width(PieceWidth)
  ) u_piece_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(piece),
    .pop      (piece_valid && piece_ready),
    .valid    (piece_valid),
    .front    (piece_front),
    .full     (piece_full),
    .count    (piece_count)
  );

  assign piece_head          = piece_front.head;
  assign piece_drop          = piece_front.drop;
  assign piece_drop_beats_m1 = piece_front.drop_beats_m1;

  logic unused_counts;
  assign unused_counts = ^{aw_count, piece_count};

`ifndef SYNTHESIS
  aw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !run) aw_valid && !aw_ready |=> aw_valid);

  // The class of a waiting AW follows the QoS registers until it is taken,
  // so it is checked once stored in the queue
  aw_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !run) aw_valid && !aw_ready |=> $stable(
    {aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_cache, aw_prot, aw_qos}
  ));

  aw_front_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_front_valid && !aw_pop |=> aw_front_valid && $stable(aw_front));

  wrap_start_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_burst == 2'b10 |->
      (aw_len == 8'd1 || aw_len == 8'd3 || aw_len == 8'd7 || aw_len == 8'd15) &&
      (aw_addr[6:0] & ((7'd1 << aw_size) - 1'b1)) == '0);

  size_supported :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_size <= 3'd6);

  drop_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_done |-> busy_q && seq_q.decerr && drop_sent_q && !drop_done_q);

  piece_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !seq_q.decerr && piece_burst == 2'b01 |->
      13'(piece_addr[11:0] >> piece_size) + 13'(piece_beats_m1) < (13'h1000 >> piece_size));
`endif

endmodule

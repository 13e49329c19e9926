// Read request path of the initiator
//
// The first piece of a bulk burst is cut straight from the AR channel, so its
// reservation in the reorder buffer, the AR handshake and the load of its head
// into the stream register all fall in one cycle. Later pieces come from the
// splitter register, one per cycle while the reorder buffer grants them, and
// ARREADY stays low until the last one has gone. A mapped critical burst is
// taken into a held register instead, and each of its pieces reserves its room
// only once the regulator has paid it, so bulk bursts keep passing it. An
// unmapped burst takes a single DECERR entry and sends nothing.
module gx_init_read
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            run,
  // AR channel
  input  logic                            ar_valid,
  output logic                            ar_ready,
  input  logic       [     AddrWidth-1:0] ar_addr,
  input  logic       [               7:0] ar_len,
  input  logic       [               2:0] ar_size,
  input  logic       [               1:0] ar_burst,
  input  logic       [               3:0] ar_cache,
  input  logic       [               2:0] ar_prot,
  input  logic       [               3:0] ar_qos,
  input  logic                            ar_crit,
  input  gx_region_t [Cfg.NumRegions-1:0] regions,
  input  logic       [TimestampWidth-1:0] timestamp,
  // ID map
  input  logic                            id_ok,
  input  logic       [  LocalIdWidth-1:0] id_local,
  output logic                            id_accept,
  // packet streams, index 0 critical
  input  logic       [               1:0] stream_ok,
  // held critical piece and its regulator release
  output logic                            held_valid,
  output logic       [               3:0] held_beats_m1,
  input  logic                            held_paid,
  output logic                            held_taken,
  output logic                            issue_valid,
  output logic                            issue_crit,
  output gx_head_t                        issue_head,
  // reorder buffer reservation
  output logic                            rd_req_valid,
  input  logic                            rd_req_ready,
  output logic       [  LocalIdWidth-1:0] rd_req_id,
  output logic                            rd_req_crit,
  output logic                            rd_req_first,
  output logic                            rd_req_last,
  output logic                            rd_req_decerr,
  output logic       [               9:0] rd_req_beats_m1,
  input  logic       [      TagWidth-1:0] rd_req_tag,
  // unmapped burst event
  input  logic                            err_ready,
  output logic                            err_valid,
  output logic                            err_crit,
  output logic       [     AddrWidth-1:0] err_addr
);

  localparam int unsigned FlitBytesLog = $clog2(Cfg.FlitWidth / 8);
  localparam int unsigned StateWidth = AddrWidth + 45;

  // Burst in progress
  typedef struct packed {
    logic [LocalIdWidth-1:0] local_id;
    logic                    crit;
    gx_coord_t               dst_x;
    gx_coord_t               dst_y;
    gx_port_e                port;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
  } burst_t;

  // Piece cut by the splitter
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [3:0]           beats_m1;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 first;
    logic                 last;
  } piece_t;

  logic                       cont_q;
  burst_t                     cont_burst_q;
  logic      [StateWidth-1:0] cont_state_q;
  logic                       held_q;
  burst_t                     held_burst_q;
  piece_t                     held_piece_q;
  logic      [StateWidth-1:0] held_state_q;

  logic                       hit;
  gx_coord_t                  dst_x;
  gx_coord_t                  dst_y;
  gx_port_e                   port;
  logic      [           2:0] tgt_bytes_log;
  burst_t                     new_burst;
  burst_t                     burst;
  logic      [StateWidth-1:0] init_state;
  logic      [StateWidth-1:0] cur_state;
  logic      [StateWidth-1:0] next_state;
  logic      [ AddrWidth-1:0] piece_addr;
  logic      [           3:0] piece_beats_m1;
  logic      [           2:0] piece_size;
  logic      [           1:0] piece_burst;
  logic                       piece_first;
  logic                       piece_last;
  logic      [           9:0] total_beats_m1;
  logic                       decerr;
  logic                       stream_free;
  logic                       want;
  logic                       grant;
  logic                       to_held;
  logic                       held_go;
  logic                       held_grant;
  logic                       ar_take;
  piece_t                     new_piece;
  piece_t                     held_next_piece;
  logic      [StateWidth-1:0] held_next_state;
  logic      [           9:0] unused_held_total;
  gx_head_t                   bulk_head;
  gx_head_t                   held_head;

  gx_init_decode #(
    .Cfg(Cfg),
    .MyX(MyX),
    .MyY(MyY)
  ) u_decode (
    .regions      (regions),
    .addr         (ar_addr),
    .hit          (hit),
    .dst_x        (dst_x),
    .dst_y        (dst_y),
    .port         (port),
    .tgt_bytes_log(tgt_bytes_log)
  );

  // The split state is cut for both answers of the decode and picked at the
  // end, so the region compare runs beside the splitter and not ahead of it.
  logic [StateWidth-1:0] fits_state;
  logic [StateWidth-1:0] wide_state;

  gx_init_split_init #(
    .FlitBytesLog(FlitBytesLog),
    .StateWidth  (StateWidth)
  ) u_split_fits (
    .ax_addr    (ar_addr),
    .ax_len     (ar_len),
    .ax_size    (ar_size),
    .ax_burst   (ar_burst),
    .fits_target(1'b1),
    .state      (fits_state)
  );

  gx_init_split_init #(
    .FlitBytesLog(FlitBytesLog),
    .StateWidth  (StateWidth)
  ) u_split_wide (
    .ax_addr    (ar_addr),
    .ax_len     (ar_len),
    .ax_size    (ar_size),
    .ax_burst   (ar_burst),
    .fits_target(1'b0),
    .state      (wide_state)
  );

  assign init_state = (ar_size <= tgt_bytes_log) ? fits_state : wide_state;

  assign cur_state  = cont_q ? cont_state_q : init_state;

  gx_init_split #(
    .StateWidth(StateWidth)
  ) u_split (
    .state         (cur_state),
    .next_state    (next_state),
    .piece_addr    (piece_addr),
    .piece_beats_m1(piece_beats_m1),
    .piece_size    (piece_size),
    .piece_burst   (piece_burst),
    .piece_first   (piece_first),
    .piece_last    (piece_last),
    .total_beats_m1(total_beats_m1)
  );

  assign new_piece = '{
          addr: piece_addr,
          beats_m1: piece_beats_m1,
          size: piece_size,
          burst: piece_burst,
          first: piece_first,
          last: piece_last
      };

  // Next piece of the held burst, cut ahead of its payment
  gx_init_split #(
    .StateWidth(StateWidth)
  ) u_held_split (
    .state         (held_state_q),
    .next_state    (held_next_state),
    .piece_addr    (held_next_piece.addr),
    .piece_beats_m1(held_next_piece.beats_m1),
    .piece_size    (held_next_piece.size),
    .piece_burst   (held_next_piece.burst),
    .piece_first   (held_next_piece.first),
    .piece_last    (held_next_piece.last),
    .total_beats_m1(unused_held_total)
  );

  assign new_burst = '{
          local_id: id_local,
          crit: ar_crit,
          dst_x: dst_x,
          dst_y: dst_y,
          port: port,
          cache: ar_cache,
          prot: ar_prot,
          qos: ar_qos
      };

  assign burst = cont_q ? cont_burst_q : new_burst;

  // A paid held piece has the reservation port first
  assign held_valid = held_q;
  assign held_beats_m1 = held_piece_q.beats_m1;
  assign held_go = held_q && held_paid && stream_ok[0];
  assign held_grant = held_go && rd_req_ready;
  assign held_taken = held_grant;

  // Reservation, the AR handshake riding on the grant of the first piece. A
  // critical AR waits while a held burst is there, to keep its ID in order.
  assign decerr = !cont_q && !hit;
  assign to_held = !cont_q && ar_crit && hit;
  assign stream_free = stream_ok[1] || decerr;
  assign want = cont_q || (run && ar_valid && id_ok && !to_held && !(ar_crit && held_q) &&
      (!decerr || err_ready));

  assign rd_req_valid = held_go || (want && stream_free);
  assign rd_req_id = held_go ? held_burst_q.local_id : burst.local_id;
  assign rd_req_crit = held_go || burst.crit;
  assign rd_req_first = held_go ? held_piece_q.first : decerr || piece_first;
  assign rd_req_last = held_go ? held_piece_q.last : decerr || piece_last;
  assign rd_req_decerr = !held_go && decerr;
  assign rd_req_beats_m1 = held_go ? 10'(held_piece_q.beats_m1) :
      decerr ? total_beats_m1 : 10'(piece_beats_m1);

  assign grant = !held_go && want && stream_free && rd_req_ready;
  assign ar_take = to_held ? !held_q : !held_go && stream_free && rd_req_ready &&
      !(ar_crit && held_q) && (!decerr || err_ready);
  assign ar_ready = !cont_q && run && id_ok && ar_take;
  assign id_accept = ar_valid && ar_ready;

  // Read request heads
  assign issue_valid = held_grant || (grant && !decerr);
  assign issue_crit = held_grant;
  assign issue_head = held_grant ? held_head : bulk_head;

  function automatic gx_head_t head_of(piece_t piece, burst_t owner, logic [TagWidth-1:0] tag,
                                       logic [TimestampWidth-1:0] stamp);
    gx_head_t head;
    head             = '0;
    head.addr        = piece.addr;
    head.size        = piece.size;
    head.burst       = piece.burst;
    head.cache       = owner.cache;
    head.prot        = owner.prot;
    head.qos         = owner.qos;
    head.split_first = piece.first;
    head.split_last  = piece.last;
    head.timestamp   = stamp + 1'b1;
    head.beats_m1    = piece.beats_m1;
    head.tag         = tag;
    head.local_id    = owner.local_id;
    head.crit        = owner.crit;
    head.msg         = MsgReadReq;
    head.src_x       = gx_coord_t'(MyX);
    head.src_y       = gx_coord_t'(MyY);
    head.dst_x       = owner.dst_x;
    head.dst_y       = owner.dst_y;
    head.port        = owner.port;
    return head;
  endfunction

  assign bulk_head = head_of(new_piece, burst, rd_req_tag, timestamp);
  assign held_head = head_of(held_piece_q, held_burst_q, rd_req_tag, timestamp);

  // Held critical burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (ar_valid && ar_ready && to_held) begin
      held_q <= 1'b1;
    end else if (held_grant && held_piece_q.last) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_valid && ar_ready && to_held) begin
      held_burst_q <= new_burst;
      held_piece_q <= new_piece;
      held_state_q <= next_state;
    end else if (held_grant) begin
      held_piece_q <= held_next_piece;
      held_state_q <= held_next_state;
    end
  end

  // Later pieces
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_q <= 1'b0;
    end else if (grant) begin
      cont_q <= !decerr && !piece_last;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      cont_burst_q <= burst;
      cont_state_q <= next_state;
    end
  end

  // Unmapped burst event
  assign err_valid = grant && decerr;
  assign err_crit  = ar_crit;
  assign err_addr  = ar_addr;

`ifndef SYNTHESIS
  ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !run) ar_valid && !ar_ready |=> ar_valid);

  ar_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !run) ar_valid && !ar_ready |=> $stable(
      {ar_addr, ar_len, ar_size, ar_burst, ar_cache, ar_prot, ar_qos, ar_crit}
  ));

  ar_handshake_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_ready && !to_held |-> grant && !cont_q);

  held_only_critical :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready && to_held |-> !held_q);

  held_burst_critical :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> held_burst_q.crit);

  held_grant_paid :
  assert property (@(posedge clk) disable iff (!rst_n) held_grant |-> held_q && held_paid);

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(held_grant && grant));

  piece_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && piece_burst == 2'b01 |->
      13'(piece_addr[11:0] >> piece_size) + 13'(piece_beats_m1) < (13'h1000 >> piece_size));

  wrap_start_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_burst == 2'b10 |->
      (ar_len == 8'd1 || ar_len == 8'd3 || ar_len == 8'd7 || ar_len == 8'd15) &&
      (ar_addr[6:0] & ((7'd1 << ar_size) - 1'b1)) == '0);

  size_supported :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_size <= 3'd6);
`endif

endmodule

// Read request path of the initiator
//
// The first piece of a burst is cut straight from the AR channel, so its
// reservation in the reorder buffer, the AR handshake and the load of its head
// into the stream register all fall in one cycle. Later pieces come from the
// splitter register, one per cycle while the reorder buffer grants them, and
// ARREADY stays low until the last one has gone. An unmapped burst takes a
// single DECERR entry instead and sends nothing.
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

  logic                       cont_q;
  burst_t                     cont_burst_q;
  logic      [StateWidth-1:0] cont_state_q;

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

  gx_init_split_init #(
    .FlitBytesLog(FlitBytesLog),
    .StateWidth  (StateWidth)
  ) u_split_init (
    .ax_addr      (ar_addr),
    .ax_len       (ar_len),
    .ax_size      (ar_size),
    .ax_burst     (ar_burst),
    .tgt_bytes_log(tgt_bytes_log),
    .state        (init_state)
  );

  assign cur_state = cont_q ? cont_state_q : init_state;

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

  // Reservation, the AR handshake riding on the grant of the first piece
  assign decerr = !cont_q && !hit;
  assign stream_free = burst.crit ? stream_ok[0] : stream_ok[1];
  assign want = cont_q || (run && ar_valid && id_ok && (!decerr || err_ready));

  assign rd_req_valid = want && (decerr || stream_free);
  assign rd_req_id = burst.local_id;
  assign rd_req_crit = burst.crit;
  assign rd_req_first = decerr || piece_first;
  assign rd_req_last = decerr || piece_last;
  assign rd_req_decerr = decerr;
  assign rd_req_beats_m1 = decerr ? total_beats_m1 : 10'(piece_beats_m1);

  assign grant = rd_req_valid && rd_req_ready;
  assign ar_ready = !cont_q && run && id_ok && (decerr ? err_ready : stream_free) && rd_req_ready;
  assign id_accept = grant && !cont_q;

  // Read request head
  assign issue_valid = grant && !decerr;
  assign issue_crit = burst.crit;

  always_comb begin
    issue_head             = '0;
    issue_head.addr        = piece_addr;
    issue_head.size        = piece_size;
    issue_head.burst       = piece_burst;
    issue_head.cache       = burst.cache;
    issue_head.prot        = burst.prot;
    issue_head.qos         = burst.qos;
    issue_head.split_first = piece_first;
    issue_head.split_last  = piece_last;
    issue_head.timestamp   = timestamp + 1'b1;
    issue_head.beats_m1    = piece_beats_m1;
    issue_head.tag         = rd_req_tag;
    issue_head.local_id    = burst.local_id;
    issue_head.crit        = burst.crit;
    issue_head.msg         = MsgReadReq;
    issue_head.src_x       = gx_coord_t'(MyX);
    issue_head.src_y       = gx_coord_t'(MyY);
    issue_head.dst_x       = burst.dst_x;
    issue_head.dst_y       = burst.dst_y;
    issue_head.port        = burst.port;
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
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready |-> grant && !cont_q);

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

// Read request path of the initiator
//
// A bulk AR whose first piece fits the registered room of the reorder buffer
// is granted in its handshake cycle: its head goes to the stream register and
// its reservation is registered for the reorder buffer, with only the decode,
// the ID lookup and the cut of the first piece computed from the port. Any
// other AR is decoded into the one-entry slot and proceeds from there with its
// exact need checked. Later pieces come from the splitter register, and a
// mapped critical burst waits in a held register, each of its pieces
// reserving room only once the regulator has paid it. A mapped critical AR
// that the regulator pays in its handshake cycle is granted on the room like a
// bulk one, and only its later pieces go through the held register.
module gx_init_read
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0,
  localparam int unsigned IdWidth = Cfg.AxiIdWidth
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  input  logic                                              run,
  input  logic                                              accept_run,
  // AR channel
  input  logic                                              ar_valid,
  output logic                                              ar_ready,
  input  logic       [       IdWidth-1:0]                   ar_id,
  input  logic       [     AddrWidth-1:0]                   ar_addr,
  input  logic       [               7:0]                   ar_len,
  input  logic       [               2:0]                   ar_size,
  input  logic       [               1:0]                   ar_burst,
  input  logic       [               3:0]                   ar_cache,
  input  logic       [               2:0]                   ar_prot,
  input  logic       [               3:0]                   ar_qos,
  input  logic                                              ar_crit,
  input  gx_region_t [Cfg.NumRegions-1:0]                   regions,
  input  logic       [TimestampWidth-1:0]                   timestamp,
  output logic                                              slot_busy,
  // ID map
  output logic       [               1:0][     IdWidth-1:0] id_lookup,
  output logic       [       IdWidth-1:0]                   id_lookup_next,
  output logic       [               1:0]                   id_lookup_crit,
  input  logic       [               1:0]                   id_ok,
  input  logic       [               1:0][LocalIdWidth-1:0] id_local,
  output logic       [               1:0]                   id_accept,
  // packet streams, index 0 critical
  input  logic       [               1:0]                   stream_ok,
  // held critical piece and its regulator release
  output logic                                              held_valid,
  output logic       [               3:0]                   held_beats_m1,
  input  logic                                              held_paid,
  output logic                                              held_taken,
  // mapped critical AR at the port and its payment
  output logic                                              port_crit_valid,
  output logic                                              port_fits,
  output logic       [               3:0]                   port_fits_beats_m1,
  output logic       [               3:0]                   port_wide_beats_m1,
  input  logic                                              port_open,
  input  logic                                              port_paid,
  output logic                                              port_taken,
  output logic                                              issue_valid,
  output logic                                              issue_crit,
  output gx_head_t   [               1:0]                   issue_head,
  output logic       [               1:0]                   issue_want,
  // reorder buffer reservation, checked there
  output logic                                              rd_req_valid,
  input  logic                                              rd_req_ready,
  output logic       [  LocalIdWidth-1:0]                   rd_req_id,
  output logic                                              rd_req_crit,
  output logic                                              rd_req_first,
  output logic                                              rd_req_last,
  output logic                                              rd_req_decerr,
  output logic       [               9:0]                   rd_req_beats_m1,
  input  logic       [      TagWidth-1:0]                   rd_req_tag,
  // reorder buffer reservation granted here on its registered room
  input  logic                                              rd_room,
  output logic                                              rd_fast_valid,
  output logic                                              rd_fast_crit,
  output logic       [  LocalIdWidth-1:0]                   rd_fast_id,
  output logic                                              rd_fast_last,
  output logic       [               9:0]                   rd_fast_beats_m1,
  output logic                                              rd_grant_possible,
  // unmapped burst event
  input  logic                                              err_ready,
  output logic                                              err_valid,
  output logic                                              err_crit,
  output logic       [     AddrWidth-1:0]                   err_addr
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

  // Decoded AR with its first piece
  typedef struct packed {
    logic [IdWidth-1:0]    id;
    logic                  crit;
    logic                  hit;
    gx_coord_t             dst_x;
    gx_coord_t             dst_y;
    gx_port_e              port;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    piece_t                piece;
    logic [9:0]            total_beats_m1;
    logic [StateWidth-1:0] state;
  } entry_t;

  logic                       slot_q;
  entry_t                     slot_entry_q;
  logic                       cont_q;
  logic                       cont_skip_q;
  burst_t                     cont_burst_q;
  logic      [StateWidth-1:0] cont_state_q;
  logic                       held_q;
  logic                       held_pick_q;
  logic                       cont_pick_q;
  logic                       held_skip_q;
  logic                       held_issued_q;
  burst_t                     held_burst_q;
  piece_t                     held_piece_q;
  logic      [StateWidth-1:0] held_state_q;

  // Port decode and first piece
  logic                       hit;
  gx_coord_t                  dst_x;
  gx_coord_t                  dst_y;
  gx_port_e                   port;
  logic      [           2:0] tgt_bytes_log;
  logic      [StateWidth-1:0] fits_state;
  logic      [StateWidth-1:0] wide_state;
  logic      [StateWidth-1:0] init_state;
  logic                       fits_target;
  piece_t                     fits_piece;
  piece_t                     wide_piece;
  piece_t                     first_piece;
  logic      [           9:0] fits_total_beats_m1;
  logic      [           9:0] wide_total_beats_m1;
  logic      [           9:0] first_total_beats_m1;
  logic      [StateWidth-1:0] unused_fits_next;
  logic      [StateWidth-1:0] unused_wide_next;
  piece_t                     unused_fits_piece;
  piece_t                     unused_wide_piece;
  entry_t                     port_entry;
  entry_t                     cur;
  burst_t                     new_burst;

  // Splitters of the later pieces
  piece_t                     cont_piece;
  logic      [StateWidth-1:0] cont_next_state;
  logic      [           9:0] unused_cont_total;
  piece_t                     held_next_piece;
  logic      [StateWidth-1:0] held_next_state;
  logic      [           9:0] unused_held_total;

  // Decisions
  logic                       port_take;
  logic                       held_take_port;
  logic                       slot_decerr;
  logic                       held_take;
  logic                       held_take_slot;
  logic                       held_load;
  logic                       held_yield_q;
  logic                       held_ready;
  logic                       held_go;
  logic                       held_grant;
  logic                       cont_want;
  logic                       cont_grant;
  logic                       slot_ready;
  logic                       slot_want;
  logic                       slot_grant;
  logic                       fast_go;
  logic                       crit_fast_go;
  logic                       crit_want;
  logic                       new_grant;
  logic                       new_last;
  gx_head_t                   new_head;
  gx_head_t                   cont_head;
  gx_head_t                   held_head;

  // Fields that a splitter step can move, in the state (page offset, both beat
  // counts and the first flag) and in a piece (page offset, beats and flags).
  // The others, the page and the size among them, stay for the whole burst.
  localparam logic [StateWidth-1:0] StateStepped = {
    (AddrWidth - 12)'(0), 12'hfff, 11'h7ff, 11'h7ff, 12'h000, 1'b0, 1'b0, 5'h00, 3'h0, 1'b1
  };
  localparam piece_t PieceStepped = '{
      addr: AddrWidth'(12'hfff),
      beats_m1: '1,
      size: '0,
      burst: '0,
      first: 1'b1,
      last: 1'b1
  };

  // Next values of the held and splitter registers, with and without a grant
  piece_t                     held_piece_kept;
  piece_t                     held_piece_granted;
  logic      [StateWidth-1:0] held_state_kept;
  logic      [StateWidth-1:0] held_state_granted;
  logic      [StateWidth-1:0] cont_state_kept;
  logic      [StateWidth-1:0] cont_state_granted;

  // First piece of an AR, cut from its fields without the splitter. Its
  // network beats less one are the length and the lead below the start side by
  // side, because the lead never reaches the next bit of the shifted length, so
  // the piece's beats and last flag need no adder. This matches the splitter
  // stepping from the initial state for every AxSIZE up to 6.
  function automatic piece_t first_piece_of(logic [AddrWidth-1:0] addr, logic [7:0] len,
                                            logic [2:0] size, logic [1:0] burst, logic fits);
    logic [ 2:0] net_size;
    logic [ 2:0] ratio_log;
    logic [ 6:0] size_mask;
    logic [12:0] ratio_mask;
    logic [12:0] lead;
    logic [12:0] window_mask;
    logic [12:0] wrap_beats;
    logic [12:0] net_beats_m1;
    logic [10:0] seg_m1;
    logic        seg_done;
    logic        fixed_narrow;
    piece_t      piece;

    net_size     = (size < 3'(FlitBytesLog)) ? size : 3'(FlitBytesLog);
    ratio_log    = size - net_size;
    size_mask    = (7'd1 << size) - 1'b1;
    ratio_mask   = (13'd1 << ratio_log) - 1'b1;
    lead         = 13'(addr[6:0] & size_mask) >> net_size;
    net_beats_m1 = (13'(len) << ratio_log) | ratio_mask;
    window_mask  = ((13'(len) + 1'b1) << size) - 1'b1;
    wrap_beats   = (13'(addr[11:0]) & window_mask) >> net_size;
    fixed_narrow = size <= 3'(FlitBytesLog) && fits;

    piece       = '0;
    piece.addr  = addr;
    piece.size  = net_size;
    piece.burst = (burst == 2'b00 && fixed_narrow) ? 2'b00 : 2'b01;
    piece.first = 1'b1;
    if (burst == 2'b00 && !fixed_narrow) begin
      // One piece per manager beat
      piece.beats_m1 = 4'(ratio_mask & ~lead);
      piece.last     = len == '0;
    end else begin
      case (burst)
        2'b10:   seg_m1 = 11'(net_beats_m1 & ~wrap_beats);
        2'b00:   seg_m1 = 11'(len);
        default: seg_m1 = 11'(net_beats_m1 & ~lead);
      endcase
      seg_done       = seg_m1[10:4] == '0 || &seg_m1;
      piece.beats_m1 = (seg_m1[10:4] == '0) ? seg_m1[3:0] : 4'hf;
      piece.last     = seg_done && (burst != 2'b10 || wrap_beats[10:0] == '0);
    end
    return piece;
  endfunction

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

  // The first piece is cut for both answers as well, because its size and
  // last flag reach the reorder buffer's counts in this cycle
  assign fits_target = ar_size <= tgt_bytes_log;
  assign init_state  = fits_target ? fits_state : wide_state;

  gx_init_split #(
    .StateWidth(StateWidth)
  ) u_first_fits (
    .state         (fits_state),
    .next_state    (unused_fits_next),
    .piece_addr    (unused_fits_piece.addr),
    .piece_beats_m1(unused_fits_piece.beats_m1),
    .piece_size    (unused_fits_piece.size),
    .piece_burst   (unused_fits_piece.burst),
    .piece_first   (unused_fits_piece.first),
    .piece_last    (unused_fits_piece.last),
    .total_beats_m1(fits_total_beats_m1)
  );

  gx_init_split #(
    .StateWidth(StateWidth)
  ) u_first_wide (
    .state         (wide_state),
    .next_state    (unused_wide_next),
    .piece_addr    (unused_wide_piece.addr),
    .piece_beats_m1(unused_wide_piece.beats_m1),
    .piece_size    (unused_wide_piece.size),
    .piece_burst   (unused_wide_piece.burst),
    .piece_first   (unused_wide_piece.first),
    .piece_last    (unused_wide_piece.last),
    .total_beats_m1(wide_total_beats_m1)
  );

  assign fits_piece  = first_piece_of(ar_addr, ar_len, ar_size, ar_burst, 1'b1);
  assign wide_piece  = first_piece_of(ar_addr, ar_len, ar_size, ar_burst, 1'b0);
  assign first_piece = fits_target ? fits_piece : wide_piece;
  assign first_total_beats_m1 = fits_target ? fits_total_beats_m1 : wide_total_beats_m1;

  assign port_entry = '{
          id: ar_id,
          crit: ar_crit,
          hit: hit,
          dst_x: dst_x,
          dst_y: dst_y,
          port: port,
          cache: ar_cache,
          prot: ar_prot,
          qos: ar_qos,
          piece: first_piece,
          total_beats_m1: first_total_beats_m1,
          state: init_state
      };

  // The AR in the slot, else the one at the port
  assign cur = slot_q ? slot_entry_q : port_entry;

  assign id_lookup = {slot_entry_q.id, port_entry.id};
  assign id_lookup_crit = {slot_entry_q.crit, port_entry.crit};
  assign id_lookup_next = slot_q ? slot_entry_q.id : port_entry.id;

  assign new_burst = '{
          local_id: slot_q ? id_local[1] : id_local[0],
          crit: cur.crit,
          dst_x: cur.dst_x,
          dst_y: cur.dst_y,
          port: cur.port,
          cache: cur.cache,
          prot: cur.prot,
          qos: cur.qos
      };

  // Splitters of the burst in progress and of the held burst
  gx_init_split #(
    .StateWidth(StateWidth)
  ) u_cont_split (
    .state         (cont_state_q),
    .next_state    (cont_next_state),
    .piece_addr    (cont_piece.addr),
    .piece_beats_m1(cont_piece.beats_m1),
    .piece_size    (cont_piece.size),
    .piece_burst   (cont_piece.burst),
    .piece_first   (cont_piece.first),
    .piece_last    (cont_piece.last),
    .total_beats_m1(unused_cont_total)
  );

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

  // ARREADY from the slot alone
  assign ar_ready = accept_run && !slot_q;
  assign port_take = ar_valid && ar_ready;
  assign slot_busy = slot_q;

  // A critical burst is held, from the port or the slot
  assign held_take_port = port_take && run && !cont_q && id_ok[0] && port_entry.crit &&
      port_entry.hit && !held_q;
  assign held_take_slot = slot_q && run && !cont_q && id_ok[1] && slot_entry_q.crit &&
      slot_entry_q.hit && !held_q;
  assign held_take = held_take_port || held_take_slot;

  // The regulator may pay a critical AR from the port at once. Granted on the
  // room, a lone piece is done, and a burst of several goes into the held
  // register with its first piece issued.
  assign port_crit_valid = held_take_port;
  assign port_fits = fits_target;
  assign port_fits_beats_m1 = fits_piece.beats_m1;
  assign port_wide_beats_m1 = wide_piece.beats_m1;
  assign crit_fast_go = port_paid && rd_room && stream_ok[0];
  assign port_taken = crit_fast_go;
  assign held_load = held_take && !(crit_fast_go && port_entry.piece.last);

  // A paid held piece has the reservation port first. The first piece of a
  // held burst of several pieces waits one cycle while its splitter steps past it.
  // A refused held piece leaves the port to the other request for one cycle,
  // because the room it waits for may only free once that request is granted.
  assign held_valid = held_pick_q;
  assign held_beats_m1 = held_piece_q.beats_m1;
  assign held_ready = held_pick_q && held_paid && (!held_skip_q || held_piece_q.last) && !held_yield_q;
  assign held_go = held_ready && stream_ok[0];
  assign held_grant = held_go && rd_req_ready;
  assign held_taken = held_grant;

  // Later pieces of a bulk burst, after the same one-cycle step
  assign cont_want = cont_pick_q && !cont_skip_q && stream_ok[1];
  assign cont_grant = !held_ready && cont_want && rd_req_ready;

  // The slot, checked exactly from its registers. A critical AR waits while a
  // held burst is there, to keep its ID in order.
  assign slot_decerr = !slot_entry_q.hit;
  assign slot_ready = slot_q && run && !cont_q && id_ok[1] && !(slot_entry_q.crit && slot_entry_q.hit) &&
      !(slot_entry_q.crit && held_q);
  assign slot_want = slot_ready && (slot_decerr ? err_ready : stream_ok[1]);
  assign slot_grant = !held_ready && slot_want && rd_req_ready;

  // The port, on the registered room for the largest first piece
  assign fast_go = port_take && run && !cont_q && !held_ready && rd_room && stream_ok[1] &&
      port_entry.hit && !port_entry.crit && id_ok[0];

  assign rd_grant_possible = held_q || cont_q || slot_q || ar_valid;

  assign id_accept = {slot_grant || held_take_slot, fast_go || held_take_port};

  // The critical stream is wanted by the port only when its AR may pay and be
  // granted, because a want that is refused costs a waiting write its boundary
  assign crit_want = port_take && run && !cont_q && !held_q && port_entry.crit && port_open &&
      rd_room;

  // Checked reservation. The fields follow a paid held piece whether or not
  // its stream can take the head, so that the streams' ready, which comes
  // late, reaches only the valid and not the reorder buffer's room update.
  assign rd_req_valid = held_ready ? held_go : (cont_want || slot_want);
  assign rd_req_id = held_ready ? held_burst_q.local_id : cont_pick_q ? cont_burst_q.local_id : id_local[1];
  assign rd_req_crit = held_ready || (cont_pick_q ? cont_burst_q.crit : slot_entry_q.crit);
  assign rd_req_first = held_ready ? held_piece_q.first : cont_pick_q ? cont_piece.first :
      slot_decerr || slot_entry_q.piece.first;
  assign rd_req_last = held_ready ? held_piece_q.last : cont_pick_q ? cont_piece.last :
      slot_decerr || slot_entry_q.piece.last;
  assign rd_req_decerr = !held_ready && !cont_pick_q && slot_decerr;
  assign rd_req_beats_m1 = held_ready ? 10'(held_piece_q.beats_m1) :
      cont_pick_q ? 10'(cont_piece.beats_m1) :
      slot_decerr ? slot_entry_q.total_beats_m1 : 10'(slot_entry_q.piece.beats_m1);

  // Reservation granted on the room
  assign rd_fast_valid = fast_go || crit_fast_go;
  assign rd_fast_crit = port_entry.crit;
  assign rd_fast_id = id_local[0];
  assign rd_fast_last = port_entry.piece.last;
  assign rd_fast_beats_m1 = 10'(port_entry.piece.beats_m1);

  // Read request heads. The streams take a head on the grant alone, and what
  // each stream is offered, and whether a read wants it, are settled ahead of
  // the reorder buffer's ready, which comes late.
  assign new_grant = fast_go || (slot_grant && !slot_decerr);
  assign new_last = cur.piece.last;
  assign issue_valid = held_grant || cont_grant || new_grant || crit_fast_go;
  assign issue_crit = held_grant || crit_fast_go;
  assign issue_head = {cont_q ? cont_head : new_head, held_pick_q ? held_head : new_head};
  // The slot's want leaves out its ID lookup, which comes late. A slot AR
  // whose ID cannot be mapped then costs a waiting write one boundary.
  assign issue_want = {
    port_take || (cont_q && !cont_skip_q) || (slot_q && run && !cont_q && !slot_decerr &&
                                              !(slot_entry_q.crit && slot_entry_q.hit)),
    held_ready || crit_want
  };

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

  assign new_head  = head_of(cur.piece, new_burst, rd_req_tag, timestamp);
  assign cont_head = head_of(cont_piece, cont_burst_q, rd_req_tag, timestamp);
  assign held_head = head_of(held_piece_q, held_burst_q, rd_req_tag, timestamp);

  // Slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
    end else if (slot_q) begin
      if (slot_grant || held_take) slot_q <= 1'b0;
    end else if (port_take && !fast_go && !held_take) begin
      slot_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!slot_q) slot_entry_q <= port_entry;
  end

  // Held critical burst. held_pick_q and cont_pick_q are copies of held_q and
  // cont_q that only pick the request fields and, for held_pick_q, tell the
  // regulator of the held piece, because the originals steer every bit of the
  // held and splitter registers and would load those paths. After a first
  // piece issued from the port, the held register steps past it like the
  // splitter register and then moves on to the second piece, and held_pick_q
  // stays low meanwhile so that nobody asks for the issued piece again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= 1'b0;
      held_pick_q   <= 1'b0;
      held_skip_q   <= 1'b0;
      held_issued_q <= 1'b0;
    end else if (held_load) begin
      held_q        <= 1'b1;
      held_pick_q   <= !crit_fast_go;
      held_skip_q   <= 1'b1;
      held_issued_q <= crit_fast_go;
    end else begin
      held_skip_q <= 1'b0;
      if (held_issued_q && !held_skip_q) begin
        held_pick_q   <= 1'b1;
        held_issued_q <= 1'b0;
      end else if (held_grant && held_piece_q.last) begin
        held_q      <= 1'b0;
        held_pick_q <= 1'b0;
      end
    end
  end

  // Turn of the reservation port after a held piece that was not granted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_yield_q <= 1'b0;
    else held_yield_q <= held_ready && !held_grant && ((cont_q && !cont_skip_q) || slot_ready);
  end

  // An empty held register follows the AR on offer, so that taking it depends
  // on no enable. Both next values are formed ahead of rd_req_ready, which
  // comes late and only picks one of them.
  always_comb begin
    held_piece_kept = held_piece_q;
    held_state_kept = held_state_q;
    if (!held_q) begin
      held_piece_kept = cur.piece;
      held_state_kept = cur.state;
    end else if (held_skip_q) begin
      held_state_kept = held_next_state;
    end else if (held_issued_q) begin
      held_piece_kept = held_next_piece;
      held_state_kept = held_next_state;
    end

    held_piece_granted = held_piece_kept;
    held_state_granted = held_state_kept;
    if (held_go && !held_skip_q) begin
      held_piece_granted = held_next_piece;
      held_state_granted = held_next_state;
    end
  end

  // rd_req_ready picks only the fields that a step moves, which keeps its
  // fanout down. The others of a grant are those kept.
  always_ff @(posedge clk) begin
    if (!held_q) held_burst_q <= new_burst;
    held_piece_q <= held_piece_kept & ~PieceStepped |
        (rd_req_ready ? held_piece_granted : held_piece_kept) & PieceStepped;
    held_state_q <= held_state_kept & ~StateStepped |
        (rd_req_ready ? held_state_granted : held_state_kept) & StateStepped;
  end

  // Later pieces. The first piece was cut from the AR, so the splitter
  // register takes the AR's initial state and steps past that piece in the
  // next cycle, which keeps a second splitter off the port's path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_q      <= 1'b0;
      cont_pick_q <= 1'b0;
      cont_skip_q <= 1'b0;
    end else if (new_grant && !new_last) begin
      cont_q      <= 1'b1;
      cont_pick_q <= 1'b1;
      cont_skip_q <= 1'b1;
    end else begin
      cont_skip_q <= 1'b0;
      if (cont_grant && cont_piece.last) begin
        cont_q      <= 1'b0;
        cont_pick_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!cont_q) cont_state_kept = cur.state;
    else if (cont_skip_q) cont_state_kept = cont_next_state;
    else cont_state_kept = cont_state_q;

    if (cont_q && !held_ready && cont_want) cont_state_granted = cont_next_state;
    else cont_state_granted = cont_state_kept;
  end

  always_ff @(posedge clk) begin
    if (!cont_q) cont_burst_q <= new_burst;
    cont_state_q <= cont_state_kept & ~StateStepped |
        (rd_req_ready ? cont_state_granted : cont_state_kept) & StateStepped;
  end

  // Unmapped burst event
  assign err_valid = slot_grant && slot_decerr;
  assign err_crit  = slot_entry_q.crit;
  assign err_addr  = slot_entry_q.piece.addr;

  // Bits of the splitter outputs that these paths do not use
  logic unused_bits;
  assign unused_bits = ^{unused_fits_next, unused_wide_next, unused_cont_total, unused_fits_piece,
                         unused_wide_piece, unused_held_total, cur.total_beats_m1, cur.id, cur.hit};

`ifndef SYNTHESIS
  ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !accept_run)
      ar_valid && !ar_ready |=> ar_valid);

  // The class of a waiting AR follows the QoS registers until it is taken,
  // so it is checked once stored in the slot
  ar_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !accept_run)
      ar_valid && !ar_ready |=> $stable(
      {ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_cache, ar_prot, ar_qos}
  ));

  // A step keeps every field outside the stepped masks
  held_step_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q |-> ((held_next_state ^ held_state_q) & ~StateStepped) == '0);

  cont_step_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      cont_q |-> ((cont_next_state ^ cont_state_q) & ~StateStepped) == '0);

  step_keeps_piece :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q && !held_skip_q |-> ((held_next_piece ^ held_piece_q) & ~PieceStepped) == '0);

  slot_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_q && !slot_grant && !held_take |=> slot_q && $stable(slot_entry_q));

  held_only_critical :
  assert property (@(posedge clk) disable iff (!rst_n) held_take |-> !held_q && cur.crit);

  pick_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_pick_q == (held_q && !held_issued_q) && cont_pick_q == cont_q);

  held_burst_critical :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> held_burst_q.crit);

  held_grant_paid :
  assert property (@(posedge clk) disable iff (!rst_n) held_grant |-> held_q && held_paid);

  checked_valid_matches_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && rd_req_ready |-> $onehot(
      {held_grant, cont_grant, slot_grant}
  ));

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {held_grant, cont_grant, slot_grant, fast_go, crit_fast_go}
  ));

  one_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n) !(held_take && (slot_grant || fast_go)));

  fast_only_from_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      fast_go || crit_fast_go |-> !slot_q && !rd_req_valid);

  // A critical AR granted at the port was mapped, accepted and paid
  crit_fast_paid :
  assert property (@(posedge clk) disable iff (!rst_n)
      crit_fast_go |-> held_take_port && port_paid && rd_fast_crit && !held_q);

  // The held register asks no one for a piece that already left
  issued_piece_not_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_issued_q |-> !held_valid && !held_paid && !held_ready);

  // The piece after an issued first piece is the burst's second
  issued_step_to_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_issued_q && !held_skip_q |=> held_pick_q && !held_piece_q.first);

  // A later bulk piece, or the slot, that wants the reservation port gets it
  // within a cycle of a refused held piece
  later_piece_not_held_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      cont_q && !cont_skip_q && held_ready && !held_grant |=> !held_ready);

  slot_not_held_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_ready && held_ready && !held_grant |=> !held_ready);

  cont_only_bulk :
  assert property (@(posedge clk) disable iff (!rst_n) cont_q |-> !cont_burst_q.crit);

  piece_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_head[!issue_crit].burst == 2'b01 |->
      13'(issue_head[!issue_crit].addr[11:0] >> issue_head[!issue_crit].size) +
      13'(issue_head[!issue_crit].beats_m1) < (13'h1000 >> issue_head[!issue_crit].size));

  grant_was_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_want[!issue_crit]);

  wrap_start_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_burst == 2'b10 |->
      (ar_len == 8'd1 || ar_len == 8'd3 || ar_len == 8'd7 || ar_len == 8'd15) &&
      (ar_addr[6:0] & ((7'd1 << ar_size) - 1'b1)) == '0);

  size_supported :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_size <= 3'd6);
`endif

endmodule

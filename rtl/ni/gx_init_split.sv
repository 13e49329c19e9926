// Burst splitter step: the next piece of a burst and the state after it
//
// Each step cuts up to piece_max network beats off the current segment, 16 for
// every burst but a wide FIXED one. The second segment of a WRAP burst starts
// at the bottom of its window once the first is used up.
module gx_init_split
  import gx_pkg::*;
#(
  parameter int unsigned StateWidth = AddrWidth + 45
) (
  input  logic [StateWidth-1:0] state,
  output logic [StateWidth-1:0] next_state,
  output logic [ AddrWidth-1:0] piece_addr,
  output logic [           3:0] piece_beats_m1,
  output logic [           2:0] piece_size,
  output logic [           1:0] piece_burst,
  output logic                  piece_first,
  output logic                  piece_last,
  output logic [           9:0] total_beats_m1
);

  localparam int unsigned BeatsWidth = 11;
  localparam int unsigned PageOffsetWidth = 12;
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [PageOffsetWidth-1:0] offset_t;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    beats_t               seg_left;
    beats_t               wrap_left;
    offset_t              wrap_addr;
    logic                 hold;
    logic                 fixed;
    logic [4:0]           piece_max;
    logic [2:0]           size;
    logic                 first;
  } split_state_t;

  if ($bits(split_state_t) != StateWidth) begin : g_width_check
    $error("StateWidth %0d must be %0d", StateWidth, $bits(split_state_t));
  end

  split_state_t cur;
  split_state_t next;

  assign cur = split_state_t'(state);

  // Next piece
  always_comb begin
    logic    [4:0] beats;
    logic          seg_done;
    offset_t       aligned;

    beats          = (cur.seg_left < beats_t'(cur.piece_max)) ? 5'(cur.seg_left) : cur.piece_max;
    seg_done       = cur.seg_left == beats_t'(beats);
    aligned        = (cur.addr[PageOffsetWidth-1:0] >> cur.size) << cur.size;

    piece_addr     = cur.addr;
    piece_beats_m1 = 4'(beats - 1'b1);
    piece_size     = cur.size;
    piece_burst    = cur.fixed ? BurstFixed : BurstIncr;
    piece_first    = cur.first;
    piece_last     = seg_done && cur.wrap_left == '0;

    next           = cur;
    next.first     = 1'b0;
    if (seg_done) begin
      next.addr[PageOffsetWidth-1:0] = cur.wrap_addr;
      next.seg_left                  = cur.wrap_left;
      next.wrap_left                 = '0;
    end else begin
      next.seg_left = cur.seg_left - beats_t'(beats);
      if (!cur.hold) begin
        next.addr[PageOffsetWidth-1:0] = aligned + (offset_t'(beats) << cur.size);
      end
    end
  end

  assign total_beats_m1 = 10'(cur.seg_left + cur.wrap_left - 1'b1);
  assign next_state     = StateWidth'(next);

endmodule

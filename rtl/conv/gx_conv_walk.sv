// Beat walker of a burst on a path narrower than its beats
//
// One step covers one beat of the narrow path. It names the chunk of the wide
// bus that the narrow beat occupies, tells whether the step ends a beat of the
// burst, and gives the next address. A burst beat no wider than the narrow
// path takes one step, and a wider one takes a step per narrow beat that holds
// its bytes, starting at its address (the lead below an unaligned address is
// skipped, as the burst splitter does). For a packed burst on a wider path,
// wide_end tells when the step fills or ends its wide beat.
module gx_conv_walk #(
  parameter int unsigned NarrowLog = 3,
  parameter int unsigned WideLog = 5,
  localparam int unsigned ChunkWidth = (WideLog > NarrowLog) ? WideLog - NarrowLog : 1
) (
  input  logic [          11:0] addr,
  input  logic [          11:0] start,
  input  logic [           2:0] size,
  input  logic [           1:0] burst,
  input  logic [           3:0] wrap_len,
  input  logic [           7:0] left,
  input  logic                  pack,
  output logic [ChunkWidth-1:0] chunk,
  output logic                  beat_end,
  output logic                  burst_end,
  output logic [          11:0] next_addr,
  output logic [           7:0] next_left,
  output logic                  wide_end
);

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [11:0] NarrowMask = 12'((1 << NarrowLog) - 1);
  localparam logic [11:0] WideMask = 12'((1 << WideLog) - 1);
  localparam logic [12:0] WideBytes = 13'(1 << WideLog);

  logic [11:0] size_mask;
  logic [11:0] wrap_mask;
  logic [11:0] beat_next;

  if (WideLog > NarrowLog) begin : g_chunk
    assign chunk = addr[WideLog-1:NarrowLog];
  end else begin : g_no_chunk
    assign chunk = '0;
  end

  assign size_mask = (12'd1 << size) - 1'b1;
  assign wrap_mask = ((12'(wrap_len) + 1'b1) << size) - 1'b1;
  assign beat_next = (addr & ~size_mask) + (12'd1 << size);
  assign beat_end  = size <= 3'(NarrowLog) || ((addr | NarrowMask) & size_mask) == size_mask;
  assign burst_end = beat_end && left == '0;

  // A WRAP whose window fits one wide beat wraps inside it, so only its end counts
  logic at_wide_edge;
  logic wraps_inside;

  assign at_wide_edge = ((addr | size_mask) & WideMask) == WideMask;
  assign wraps_inside = burst == BurstWrap && ((13'(wrap_len) + 1'b1) << size) <= WideBytes;
  assign wide_end     = !pack || burst_end || (at_wide_edge && !wraps_inside);

  always_comb begin
    next_left = left;
    next_addr = (addr & ~NarrowMask) + NarrowMask + 1'b1;
    if (beat_end) begin
      next_left = left - 1'b1;
      case (burst)
        BurstFixed: next_addr = start;
        BurstWrap:  next_addr = (addr & ~wrap_mask) | (beat_next & wrap_mask);
        default:    next_addr = beat_next;
      endcase
    end
  end

endmodule

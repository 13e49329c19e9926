// Initial splitter state of a burst from its address channel fields
//
// A burst is held as at most two segments of network beats, the second one
// being the part of a WRAP burst below its start address. A FIXED burst of
// manager beats wider than the flit or the target port becomes one piece per
// manager beat, so its piece size is the number of network beats in one.
module gx_init_split_init
  import gx_pkg::*;
#(
  parameter int unsigned FlitBytesLog = 4,
  parameter int unsigned StateWidth   = AddrWidth + 45
) (
  input  logic [ AddrWidth-1:0] ax_addr,
  input  logic [           7:0] ax_len,
  input  logic [           2:0] ax_size,
  input  logic [           1:0] ax_burst,
  input  logic                  fits_target,
  output logic [StateWidth-1:0] state
);

  localparam int unsigned BeatsWidth = 11;
  localparam int unsigned WideWidth = 13;
  localparam int unsigned PageOffsetWidth = 12;
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;

  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [WideWidth-1:0] wide_t;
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

  split_state_t init;

  always_comb begin
    logic  [2:0] net_size;
    logic  [2:0] ratio_log;
    logic  [6:0] size_mask;
    logic  [6:0] lead_bytes;
    wide_t       beats;
    wide_t       net_beats;
    wide_t       lead;
    wide_t       window_mask;
    wide_t       window_offset;
    logic  [4:0] per_beat;
    logic        fixed_narrow;

    net_size       = (ax_size < 3'(FlitBytesLog)) ? ax_size : 3'(FlitBytesLog);
    ratio_log      = ax_size - net_size;
    size_mask      = (7'd1 << ax_size) - 1'b1;
    beats          = wide_t'(ax_len) + 1'b1;
    net_beats      = beats << ratio_log;
    // Network beats of the first manager beat that lie below the start address
    lead_bytes     = ax_addr[6:0] & size_mask;
    lead           = wide_t'(lead_bytes) >> net_size;
    window_mask    = (beats << ax_size) - 1'b1;
    window_offset  = wide_t'(ax_addr[PageOffsetWidth-1:0]) & window_mask;
    per_beat       = (5'd1 << ratio_log) - 5'(lead);
    fixed_narrow   = ax_size <= 3'(FlitBytesLog) && fits_target;

    init           = '0;
    init.addr      = ax_addr;
    init.size      = net_size;
    init.first     = 1'b1;
    init.piece_max = 5'(MaxPacketBeats);
    case (ax_burst)
      BurstWrap: begin
        init.seg_left = beats_t'(net_beats - (window_offset >> net_size));
        init.wrap_left = beats_t'(window_offset >> net_size);
        init.wrap_addr = offset_t'(ax_addr[PageOffsetWidth-1:0] & ~window_mask[PageOffsetWidth-1:0]);
      end
      BurstFixed: begin
        init.hold = 1'b1;
        if (fixed_narrow) begin
          init.fixed    = 1'b1;
          init.seg_left = beats_t'(beats);
        end else begin
          init.piece_max = per_beat;
          init.seg_left  = beats_t'(beats) * beats_t'(per_beat);
        end
      end
      default: begin
        init.seg_left = beats_t'(net_beats - lead);
      end
    endcase
  end

  assign state = StateWidth'(init);

endmodule

// Network-beat and port-beat forms of a target port's AR and AW
//
// The walkers need each burst in network beats, and the port takes it in port
// beats. A target that presents port beats also gives the AxSIZE of the
// network beat, from which the network form is rebuilt. For a target that
// presents network beats we make the port form here instead.
module gx_conv_tgt_shape
  import gx_conv_pkg::*;
#(
  parameter int unsigned PortLog = 3,
  parameter int unsigned FlitLog = 4,
  parameter bit Async = 1'b0,
  parameter bit PortBeats = 1'b1,
  parameter type ax_t = gx_axi_pkg::gx_axi_ax_t
) (
  input  ax_t        ar,
  input  ax_t        aw,
  input  logic [2:0] ar_beat_size,
  input  logic [2:0] aw_beat_size,
  output ax_t        net_ar,
  output ax_t        net_aw,
  output ax_t        port_ar,
  output ax_t        port_aw,
  output logic       aw_pack
);

  localparam bit Narrow = PortLog < FlitLog;
  localparam bit Wider = PortLog > FlitLog;

  // A modifiable INCR write piece of flit-width beats is packed into port
  // beats at an asynchronous wider port, whose W crossing can collect a packed
  // burst to send back to back. Reads are never packed, since the target takes
  // one flit a cycle and RREADY must stay high.
  function automatic logic packs(logic modifiable, logic [1:0] burst, logic [2:0] size);
    return Async && Wider && modifiable && burst == BurstIncr && size == 3'(FlitLog);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic ax_t to_port(ax_t ax, logic pack);
    ax_t                   result;
    logic           [ 2:0] port_size;
    logic           [11:0] beats;
    logic           [11:0] lead;
    gx_conv_shape_t        shape;
    result    = ax;
    port_size = 3'(PortLog);
    beats     = (12'(ax.len) + 1'b1) << (ax.size - port_size);
    lead      = (ax.addr[11:0] & ((12'd1 << ax.size) - 1'b1)) >> port_size;
    shape     = pack_shape(ax.addr[11:0], ax.len, ax.size, ax.burst, pack, PortLog);
    if (Narrow && ax.size > port_size && ax.burst != BurstFixed) begin
      result.len  = 8'(beats - lead - 1'b1);
      result.size = port_size;
    end else if (shape.pack) begin
      result.len  = shape.len;
      result.size = shape.size;
    end
    return result;
  endfunction

  // The port-beat piece back in network beats of beat_size bytes, which is
  // exact because the lead below the start address is all that the port form
  // leaves out
  function automatic ax_t to_network(ax_t ax, logic [2:0] beat_size);
    ax_t         result;
    logic [ 2:0] port_size;
    logic [11:0] lead;
    logic [11:0] beats;
    result    = ax;
    port_size = 3'(PortLog);
    lead      = (ax.addr[11:0] & ((12'd1 << beat_size) - 1'b1)) >> port_size;
    beats     = 12'(ax.len) + 1'b1 + lead;
    if (beat_size > port_size && ax.burst != BurstFixed) begin
      result.len  = 8'((beats >> (beat_size - port_size)) - 1'b1);
      result.size = beat_size;
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign aw_pack = packs(net_aw.cache[1], net_aw.burst, net_aw.size);

  if (Narrow && PortBeats) begin : g_port_beats
    assign net_ar  = to_network(ar, ar_beat_size);
    assign net_aw  = to_network(aw, aw_beat_size);
    assign port_ar = ar;
    assign port_aw = aw;
  end else begin : g_network_beats
    logic unused_beat_size;
    assign unused_beat_size = ^{ar_beat_size, aw_beat_size};
    assign net_ar = ar;
    assign net_aw = aw;
    if (Narrow) begin : g_rewrite
      assign port_ar = to_port(ar, 1'b0);
      assign port_aw = to_port(aw, 1'b0);
    end else begin : g_pass
      assign port_ar = ar;
      assign port_aw = (Async && Wider) ? to_port(aw, aw_pack) : aw;
    end
  end

endmodule

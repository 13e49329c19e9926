// Widths and burst arithmetic shared by the width and clock converters
package gx_conv_pkg;

  import gx_pkg::*;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Port width code to bytes and bits
  function automatic int unsigned port_bytes_log(gx_ep_width_e width);
    return 3 + int'(width);
  endfunction

  function automatic int unsigned port_bits(gx_ep_width_e width);
    return 64 << int'(width);
  endfunction

  // The top-level bundle must hold the port and the flit bundle the flit
  function automatic bit bundles_match(int unsigned flit_bits, int unsigned flit_width,
                                       int unsigned bundle_bits, int unsigned bundle_id_width,
                                       int unsigned data_bits, int unsigned id_width);
    return flit_bits == flit_width && bundle_bits >= data_bits && bundle_id_width == id_width;
  endfunction

  // A burst in beats of 2**wide_log bytes, in the low twelve address bits
  typedef struct packed {
    logic        pack;
    logic [11:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } gx_conv_shape_t;

  // Packed form of a modifiable INCR or WRAP burst. An INCR keeps its start
  // and covers the same bytes. A WRAP whose window fits one wide beat becomes
  // one INCR beat at the window start, and a wider window stays WRAP only
  // from a wide-aligned start, because any other start would return the low
  // bytes of its first wide beat last. Every other burst is left as it is.
  // verilator lint_off WIDTHEXPAND
  function automatic gx_conv_shape_t pack_shape(logic [11:0] addr, logic [7:0] len,
                                                logic [2:0] size, logic [1:0] burst,
                                                logic modifiable, int unsigned wide_log);
    gx_conv_shape_t shape;
    logic [12:0] span;
    logic [12:0] last;
    logic [11:0] wide_mask;
    logic [11:0] start;

    span      = (13'(len) + 1'b1) << size;
    start     = addr & ~((12'd1 << size) - 12'd1);
    last      = 13'(start) + span - 13'd1;
    wide_mask = 12'((1 << wide_log) - 1);

    shape     = '{pack: 1'b0, addr: addr, len: len, size: size, burst: burst};
    if (modifiable && burst == BurstIncr) begin
      shape.pack = 1'b1;
      shape.len  = 8'((last >> wide_log) - 13'(addr >> wide_log));
      shape.size = 3'(wide_log);
    end else if (modifiable && burst == BurstWrap) begin
      if (span <= 13'(1 << wide_log)) begin
        shape.pack  = 1'b1;
        shape.addr  = addr & ~(12'(span) - 1'b1);
        shape.len   = '0;
        shape.size  = 3'(wide_log);
        shape.burst = BurstIncr;
      end else if ((addr & wide_mask) == '0) begin
        shape.pack = 1'b1;
        shape.len  = 8'((span >> wide_log) - 1'b1);
        shape.size = 3'(wide_log);
      end
    end
    return shape;
  endfunction
  // verilator lint_on WIDTHEXPAND

  // A piece of network beats in beats of 2**port_log bytes, for a target port
  // narrower than its beats. A FIXED piece is left as it is.
  // verilator lint_off UNUSEDSIGNAL
  function automatic gx_conv_shape_t port_shape(logic [11:0] addr, logic [7:0] len,
                                                logic [2:0] size, logic [1:0] burst,
                                                int unsigned port_log);
    gx_conv_shape_t shape;
    logic [2:0] port_size;
    logic [11:0] beats;
    logic [11:0] lead;

    port_size = 3'(port_log);
    beats     = (12'(len) + 12'd1) << (size - port_size);
    lead      = (addr & ((12'd1 << size) - 12'd1)) >> port_size;
    shape     = '{pack: 1'b0, addr: addr, len: len, size: size, burst: burst};
    if (size > port_size && burst != BurstFixed) begin
      shape.pack = 1'b1;
      shape.len  = 8'(beats - lead - 12'd1);
      shape.size = port_size;
    end
    return shape;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage

// Request record of the target interface and its conversions
package gx_tgt_pkg;

  import gx_pkg::*;
  import gx_conv_pkg::*;

  // Return-ID entry numbers, wide enough for the 16 nodes of any build
  typedef logic [NodeWidth-1:0] gx_tgt_entry_t;

  // The head fields that a request needs past the ejection buffer
  typedef struct packed {
    logic [AddrWidth-1:0]    addr;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic                    split_first;
    logic                    split_last;
    logic [3:0]              beats_m1;
    logic [TagWidth-1:0]     tag;
    logic [LocalIdWidth-1:0] local_id;
    gx_coord_t               src_x;
    gx_coord_t               src_y;
    gx_tgt_entry_t           entry;
  } gx_tgt_request_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic gx_tgt_request_t gx_tgt_request(gx_head_t head, gx_tgt_entry_t entry);
    gx_tgt_request_t request;
    request.addr        = head.addr;
    request.size        = head.size;
    request.burst       = head.burst;
    request.cache       = head.cache;
    request.prot        = head.prot;
    request.qos         = head.qos;
    request.split_first = head.split_first;
    request.split_last  = head.split_last;
    request.beats_m1    = head.beats_m1;
    request.tag         = head.tag;
    request.local_id    = head.local_id;
    request.src_x       = head.src_x;
    request.src_y       = head.src_y;
    request.entry       = entry;
    return request;
  endfunction

  function automatic gx_head_t gx_tgt_head(gx_tgt_request_t request, gx_msg_e msg);
    gx_head_t head;
    head             = '0;
    head.addr        = request.addr;
    head.size        = request.size;
    head.burst       = request.burst;
    head.cache       = request.cache;
    head.prot        = request.prot;
    head.qos         = request.qos;
    head.split_first = request.split_first;
    head.split_last  = request.split_last;
    head.beats_m1    = request.beats_m1;
    head.tag         = request.tag;
    head.local_id    = request.local_id;
    head.src_x       = request.src_x;
    head.src_y       = request.src_y;
    head.msg         = msg;
    return head;
  endfunction

  // AR or AW of a request, its ID the class half and the entry, in beats of
  // 2**port_log bytes where the port is narrower than the flit
  function automatic gx_axi_pkg::gx_axi_ax_t gx_tgt_ax(gx_tgt_request_t request, logic crit,
                                                       int unsigned entries, int unsigned port_log,
                                                       int unsigned flit_log);
    gx_axi_pkg::gx_axi_ax_t ax;
    gx_conv_shape_t         shape;
    ax = '0;
    ax.id    = crit ? gx_axi_pkg::IdWidth'(entries) + gx_axi_pkg::IdWidth'(request.entry)
                    : gx_axi_pkg::IdWidth'(request.entry);
    ax.addr = request.addr;
    ax.len = 8'(request.beats_m1);
    ax.size = request.size;
    ax.burst = request.burst;
    ax.cache = request.cache;
    ax.prot = request.prot;
    ax.qos = request.qos;
    if (port_log < flit_log) begin
      shape   = port_shape(request.addr[11:0], ax.len, ax.size, ax.burst, port_log);
      ax.len  = shape.len;
      ax.size = shape.size;
    end
    return ax;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage

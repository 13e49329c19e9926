// Build settings, transaction classes and expected values of the target testbench

// Default target nodes: a port at least as wide as the flit in both builds
`ifndef GX_TGT_X
`define GX_TGT_X 1
`endif
`ifndef GX_TGT_Y
`ifdef GX_LARGE
`define GX_TGT_Y 1
`else
`define GX_TGT_Y 0
`endif
`endif

package gx_target_env_pkg;
  import gx_pkg::*;

`ifdef GX_LARGE
  localparam gx_cfg_t Cfg = GxCfgLarge;
`else
  localparam gx_cfg_t Cfg = GxCfgSmall;
`endif

  localparam int FlitBits = Cfg.FlitWidth;
  localparam int FlitBytes = FlitBits / 8;
  localparam int PayloadBits = FlitBits + FlitBytes;
  localparam int MeshX = Cfg.MeshX;
  localparam int Nodes = Cfg.MeshX * Cfg.MeshY;
  localparam int Share = Cfg.RetIdShare;
  localparam int Depth = Cfg.VcDepth;
  localparam int RespSlots = Cfg.RespStageSlots;
  localparam int CritSlots = 16;
  localparam int WriteTrackers = 16;
  localparam int WrBulkSlots = Cfg.WrStageBulk;
  localparam int WrCritSlots = Cfg.WrStageCrit;
  localparam int CritReadQueue = Cfg.CritReadQueue;
  localparam int TgtX = `GX_TGT_X;
  localparam int TgtY = `GX_TGT_Y;
  localparam int TgtNode = TgtY * MeshX + TgtX;
  localparam int TgtBytes = 8 << Cfg.TgtWidth[TgtNode];
  localparam int Tags = 64;
  localparam int Lids = 16;
  localparam int Tables = 4;

  typedef logic [FlitBits-1:0] data_t;
  typedef logic [FlitBytes-1:0] strb_t;
  typedef logic [PayloadBits-1:0] payload_t;
  typedef logic [AddrWidth-1:0] addr_t;

  localparam logic [1:0] Okay = 2'd0;
  localparam logic [1:0] ExOkay = 2'd1;
  localparam logic [1:0] SlvErr = 2'd2;
  localparam logic [1:0] DecErr = 2'd3;

  localparam logic [1:0] BurstFixed = 2'd0;
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam logic [1:0] BurstWrap = 2'd2;

  typedef class tgt_piece;

  // What the target owes one source: a read piece, or a whole write burst
  class tgt_unit;
    int src;
    int lid;
    int tag;
    bit write;
    bit crit;
    int pieces;
    int answered;
    int table_index;
    int entry;
    logic [1:0] merged;
    bit exokay;
    longint ready_cycle;
    int data_sent;
    bit head_shown;
    bit dropped;
    int serial;
    tgt_piece members[$];

    function tgt_piece first_piece();
      return members[0];
    endfunction
  endclass

  // One request packet and its AXI burst
  class tgt_piece;
    tgt_unit unit;
    int src;
    int lid;
    int tag;
    bit write;
    bit crit;
    bit first;
    bit last;
    addr_t addr;
    int size;
    bit fixed;
    int beats;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [15:0] stamp;
    payload_t head;
    data_t wdata[$];
    strb_t wstrb[$];
    logic [7:0] axlen;
    logic [2:0] axsize;
    logic [1:0] axburst;
    longint head_cycle;
    longint tail_cycle;
    int axi_id;
    longint staged_cycle;
    longint shown_cycle;
    bit addr_done;
    int w_taken;
    bit w_done;
    longint answer_at;
    longint b_cycle;
    data_t rdata[$];
    logic [1:0] rresp[$];
    int r_taken;
    int flits_out;
    bit dropped;
    longint doomed_at;
    int serial;
  endclass

  // Error events owed for one piece, or for one response with an unknown ID
  class tgt_err_owed;
    tgt_piece piece;
    bit write;
    bit crit;
    addr_t addr;
    int kinds;
    int seen;
    longint cycle;
  endclass

  function automatic addr_t align(addr_t a, longint s);
    return a - (a % s);
  endfunction

  function automatic int log2i(int v);
    int r = 0;
    while ((1 << (r + 1)) <= v) r++;
    return r;
  endfunction

  function automatic int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic int rank(logic [1:0] r);
    return r == DecErr ? 2 : r == SlvErr ? 1 : 0;
  endfunction

  function automatic logic [1:0] worse(logic [1:0] a, logic [1:0] b);
    return rank(b) > rank(a) ? b : a;
  endfunction

  function automatic int node_x(int n);
    return n % MeshX;
  endfunction

  function automatic int node_y(int n);
    return n / MeshX;
  endfunction

  // Bytes [lo, hi) of network beat j of a piece
  function automatic void beat_range(tgt_piece p, int j, output addr_t lo, output addr_t hi);
    longint zn = longint'(1) << p.size;
    addr_t base;
    if (p.fixed) begin
      lo = p.addr;
      hi = align(p.addr, zn) + zn;
    end else begin
      base = align(p.addr, zn) + j * zn;
      lo = base < p.addr ? p.addr : base;
      hi = base + zn;
    end
  endfunction

  // AXI form of a piece at the target port (interface specification, "Burst splitting")
  function automatic void axi_form(tgt_piece p);
    int zn = 1 << p.size;
    int zt = min2(zn, TgtBytes);
    addr_t e;
    if (p.fixed) begin
      p.axburst = BurstFixed;
      p.axsize = 3'(p.size);
      p.axlen = 8'(p.beats - 1);
    end else begin
      e = align(p.addr, zn) + p.beats * zn;
      p.axburst = BurstIncr;
      p.axsize = 3'(log2i(zt));
      p.axlen = 8'((e - align(p.addr, zt)) / zt - 1);
    end
  endfunction

  function automatic tgt_piece new_piece(addr_t addr, int size, bit fixed, int beats);
    tgt_piece p = new;
    p.addr = addr;
    p.size = size;
    p.fixed = fixed;
    p.beats = beats;
    return p;
  endfunction

  // Cut [sa, se) into pieces of at most 16 network beats of zn bytes
  function automatic void cut_span(addr_t sa, addr_t se, int zn, ref tgt_piece pieces[$]);
    addr_t base = align(sa, zn);
    int total = int'((se - base) / zn);
    for (int k = 0; 16 * k < total; k++)
      pieces.push_back(new_piece(k == 0 ? sa : base + 16 * k * zn, log2i(zn), 0,
                                 min2(16, total - 16 * k)));
  endfunction

  // Pieces of one manager burst, as the initiator cuts it for this target
  function automatic void split_burst(addr_t a, int s, int len, logic [1:0] kind,
                                      ref tgt_piece pieces[$]);
    int z = 1 << s;
    int zn = min2(z, FlitBytes);
    int n = len + 1;
    addr_t w0;
    if (kind == BurstFixed) begin
      if (z <= FlitBytes && z <= TgtBytes) begin
        for (int k = 0; k < n; k += 16) pieces.push_back(new_piece(a, s, 1, min2(16, n - k)));
      end else begin
        for (int k = 0; k < n; k++)
          pieces.push_back(new_piece(a, log2i(zn), 0,
                                     int'((align(a, z) + z - align(a, zn)) / zn)));
      end
    end else if (kind == BurstIncr) begin
      cut_span(a, align(a, z) + n * z, zn, pieces);
    end else begin
      w0 = align(a, n * z);
      if (a == w0) begin
        cut_span(a, a + n * z, zn, pieces);
      end else begin
        cut_span(a, w0 + n * z, zn, pieces);
        cut_span(w0, a, zn, pieces);
      end
    end
  endfunction

  function automatic payload_t request_head(tgt_piece p, payload_t filler);
    gx_head_t h = '0;
    payload_t flit = filler;
    h.addr = p.addr;
    h.size = 3'(p.size);
    h.burst = p.fixed ? BurstFixed : BurstIncr;
    h.cache = p.cache;
    h.prot = p.prot;
    h.qos = p.qos;
    h.split_first = p.first;
    h.split_last = p.last;
    h.resp = Okay;
    h.timestamp = p.stamp;
    h.beats_m1 = 4'(p.beats - 1);
    h.tag = TagWidth'(p.tag);
    h.local_id = LocalIdWidth'(p.lid);
    h.crit = p.crit;
    h.msg = p.write ? MsgWriteReq : MsgReadReq;
    h.src_x = CoordWidth'(node_x(p.src));
    h.src_y = CoordWidth'(node_y(p.src));
    h.dst_x = CoordWidth'(TgtX);
    h.dst_y = CoordWidth'(TgtY);
    h.port = PortLocal;
    flit[HeadWidth-1:0] = h;
    return flit;
  endfunction

endpackage

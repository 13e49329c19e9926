// AXI subordinate at one target port with channel readiness under test control
module gx_reset_subordinate
  import gx_axi_pkg::*;
  import gx_reset_pkg::*;
#(
  parameter int Node = 0,
  parameter int PortBytes = 8
) (
  input  logic           clk,
  input  logic           rst_n,
  input  gx_axi_req512_t req,
  output gx_axi_rsp512_t rsp
);

  typedef struct {
    ax_rec_t ax;
    int      beats;
    bit      taken;
  } write_t;

  // Test controls, w_budget below zero takes W beats without limit
  bit aw_enable;
  bit ar_enable;
  int w_budget;
  bit zero_fill_ok;

  logic [7:0]   memory[longint];
  write_t       writes[$];
  gx_axi_b_t    b_queue[$];
  longint       b_addr[$];
  gx_axi_r512_t r_queue[$];
  longint       r_addr[$];
  ax_rec_t      aw_log[$];
  ax_rec_t      ar_log[$];
  realtime      b_taken[longint];
  realtime      r_last_taken[longint];
  bit           aw_shown;
  bit           ar_shown;
  realtime      ar_shown_at;
  int           zero_beats;
  int           edges_since_reset;

  initial begin
    rsp = '0;
    aw_enable = 1;
    ar_enable = 1;
    w_budget = -1;
    zero_fill_ok = 0;
    aw_shown = 0;
    ar_shown = 0;
    zero_beats = 0;
    edges_since_reset = 0;
  end

  function automatic logic [7:0] peek(longint addr);
    return memory.exists(addr) ? memory[addr] : fresh_byte(addr);
  endfunction

  function automatic ax_rec_t record(gx_axi_ax_t ax, realtime shown);
    return '{id: int'(ax.id), addr: longint'(ax.addr), len: int'(ax.len), size: int'(ax.size),
             burst: int'(ax.burst), shown: shown, taken: $realtime};
  endfunction

  function automatic longint beat_addr(ax_rec_t ax, int beat);
    longint step;
    step = longint'(1) << ax.size;
    return (ax.addr & ~(step - 1)) + beat * step;
  endfunction

  // One W beat against its burst, then into memory
  function automatic void take_w(gx_axi_w512_t w);
    int owner;
    longint addr;
    longint lane_base;
    logic [63:0] strb;
    owner = -1;
    foreach (writes[i]) begin
      if (owner < 0 && writes[i].beats <= writes[i].ax.len) owner = i;
    end
    if (owner < 0) $fatal(1, "target %0d: W beat with no AW presented or owed beats", Node);

    addr = beat_addr(writes[owner].ax, writes[owner].beats);
    lane_base = addr - addr % PortBytes;
    strb = '0;
    for (int lane = 0; lane < (1 << writes[owner].ax.size); lane++) strb[addr % PortBytes + lane] = 1'b1;
    if (w.last != (writes[owner].beats == writes[owner].ax.len)) begin
      $fatal(1, "target %0d: WLAST %0b on beat %0d of the write at 0x%0h, AWLEN %0d", Node, w.last,
             writes[owner].beats, writes[owner].ax.addr, writes[owner].ax.len);
    end
    if (w.strb == '0) begin
      if (!zero_fill_ok || w.data != '0) begin
        $fatal(1, "target %0d: zero-strobe W beat %0d of the write at 0x%0h (data zero %0b)", Node,
               writes[owner].beats, writes[owner].ax.addr, w.data == '0);
      end
      zero_beats++;
    end else begin
      if (w.strb != strb) begin
        $fatal(1, "target %0d: WSTRB 0x%016h on beat %0d of the write at 0x%0h, expected 0x%016h",
               Node, w.strb, writes[owner].beats, writes[owner].ax.addr, strb);
      end
      for (int lane = 0; lane < PortBytes; lane++) begin
        if (strb[lane]) begin
          if (w.data[lane*8+:8] != write_byte(lane_base + lane)) begin
            $fatal(1, "target %0d: W beat %0d of the write at 0x%0h has byte 0x%02h at 0x%0h, expected 0x%02h",
                   Node, writes[owner].beats, writes[owner].ax.addr, w.data[lane*8+:8],
                   lane_base + lane, write_byte(lane_base + lane));
          end
          memory[lane_base + lane] = w.data[lane*8+:8];
        end
      end
    end
    writes[owner].beats++;
  endfunction

  function automatic void take_ar(gx_axi_ax_t ar);
    ax_rec_t ax;
    ax = record(ar, ar_shown_at);
    ar_log.push_back(ax);
    for (int beat = 0; beat <= ax.len; beat++) begin
      gx_axi_r512_t r;
      longint addr;
      longint lane_base;
      addr = beat_addr(ax, beat);
      lane_base = addr - addr % PortBytes;
      r = '0;
      r.id = ar.id;
      for (int lane = 0; lane < PortBytes; lane++) r.data[lane*8+:8] = peek(lane_base + lane);
      r.last = beat == ax.len;
      r_queue.push_back(r);
      r_addr.push_back(ax.addr);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
      writes.delete();
      b_queue.delete();
      b_addr.delete();
      r_queue.delete();
      r_addr.delete();
      aw_shown = 0;
      ar_shown = 0;
      edges_since_reset <= 0;
    end else begin
      edges_since_reset <= edges_since_reset + 1;
      if (edges_since_reset < 2 && (rsp.r_valid && req.r_ready || rsp.b_valid && req.b_ready)) begin
        $fatal(1, "target %0d: response taken in the first two cycles after reset", Node);
      end
      if (edges_since_reset >= 2 && (rsp.r_valid && !req.r_ready || rsp.b_valid && !req.b_ready)) begin
        $fatal(1, "target %0d: RREADY or BREADY low out of reset", Node);
      end

      // Requests
      if (req.aw_valid && !aw_shown) begin
        writes.push_back('{ax: record(req.aw, $realtime), beats: 0, taken: 0});
        aw_shown = 1;
      end
      if (req.ar_valid && !ar_shown) begin
        ar_shown_at = $realtime;
        ar_shown = 1;
      end
      if (req.w_valid && rsp.w_ready) begin
        take_w(req.w);
        if (w_budget > 0) w_budget--;
      end
      if (req.aw_valid && rsp.aw_ready) begin
        foreach (writes[i]) begin
          if (!writes[i].taken) begin
            writes[i].taken = 1;
            writes[i].ax.taken = $realtime;
            aw_log.push_back(writes[i].ax);
            break;
          end
        end
        aw_shown = 0;
      end
      if (req.ar_valid && rsp.ar_ready) begin
        take_ar(req.ar);
        ar_shown = 0;
      end
      while (writes.size() != 0 && writes[0].taken && writes[0].beats > writes[0].ax.len) begin
        b_queue.push_back('{id: 8'(writes[0].ax.id), resp: 2'b00});
        b_addr.push_back(writes[0].ax.addr);
        void'(writes.pop_front());
      end

      // Responses
      if (rsp.b_valid && req.b_ready) begin
        b_taken[b_addr[0]] = $realtime;
        void'(b_queue.pop_front());
        void'(b_addr.pop_front());
      end
      if (rsp.r_valid && req.r_ready) begin
        if (r_queue[0].last) r_last_taken[r_addr[0]] = $realtime;
        void'(r_queue.pop_front());
        void'(r_addr.pop_front());
      end
      rsp.b_valid <= b_queue.size() != 0;
      if (b_queue.size() != 0) rsp.b <= b_queue[0];
      rsp.r_valid <= r_queue.size() != 0;
      if (r_queue.size() != 0) rsp.r <= r_queue[0];

      rsp.aw_ready <= aw_enable;
      rsp.ar_ready <= ar_enable;
      rsp.w_ready <= w_budget != 0;
    end
  end

endmodule

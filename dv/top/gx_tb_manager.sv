// AXI manager at one initiator port, checked against the model
module gx_tb_manager
  import gx_axi_pkg::*;
  import gx_tb_pkg::*;
#(
  parameter int Node = 0,
  parameter int Nodes = 4,
  parameter int PortBytes = 8
) (
  input  logic           clk,
  input  logic           rst_n,
  output gx_axi_req512_t req,
  input  gx_axi_rsp512_t rsp
);

  typedef struct {
    gx_txn_t txn;
    int      beat;
  } w_burst_t;

  longint   cycle;
  int       edges_since_reset;
  bit       ar_busy;
  bit       aw_busy;
  bit       w_busy;
  gx_txn_t  ar_txn;
  gx_txn_t  aw_txn;
  int       aw_delay;
  w_burst_t w_queue[$];
  int       reads_out;
  int       writes_out;
  longint   aw_taken;
  longint   w_bursts_taken;
  bit       aw_taken_now;

  function automatic bit idle();
    return !ar_busy && !aw_busy && !w_busy && w_queue.size() == 0 && reads_out == 0
           && writes_out == 0 && read_queue[Node].size() == 0 && write_queue[Node].size() == 0
           && random_reads[Node] == 0 && random_writes[Node] == 0;
  endfunction

  function automatic gx_axi_ax_t ax_of(gx_txn_t txn);
    gx_axi_ax_t ax;
    ax.id = txn.id;
    ax.addr = txn.addr[39:0];
    ax.len = 8'(txn.len);
    ax.size = 3'(txn.size);
    ax.burst = 2'(txn.burst);
    ax.lock = txn.lock;
    ax.cache = txn.cache;
    ax.prot = txn.prot;
    ax.qos = txn.qos;
    return ax;
  endfunction

  function automatic int model_request(gx_txn_t txn);
    int handle;
    handle = gx_model_req(Node, txn.write, int'(txn.id), txn.addr, txn.len, txn.size, txn.burst,
                          int'(txn.lock), int'(txn.cache), int'(txn.prot), int'(txn.qos), now_ps());
    model_check(handle, $sformatf("initiator %0d %s", Node, txn.write ? "AW" : "AR"));
    if (txn.tag >= 0) handle_of_tag[txn.tag] = handle;
    if (!txn.write && txn.match_tag >= 0) gx_model_must_match(handle, handle_of_tag[txn.match_tag]);
    return handle;
  endfunction

  // Byte range of beat `beat`, as offsets from the aligned window of the port
  function automatic void beat_bytes(gx_txn_t txn, int beat, output longint start,
                                     output longint stop);
    longint z;
    longint aligned;
    longint total;
    longint base;
    z = longint'(1) << txn.size;
    aligned = txn.addr - txn.addr % z;
    case (txn.burst)
      BurstFixed: begin
        start = txn.addr;
        stop = aligned + z;
      end
      BurstWrap: begin
        total = longint'(txn.len + 1) * z;
        base = txn.addr - txn.addr % total;
        start = base + (txn.addr - base + longint'(beat) * z) % total;
        stop = start + z;
      end
      default: begin
        start = beat == 0 ? txn.addr : aligned + longint'(beat) * z;
        stop = aligned + longint'(beat + 1) * z;
      end
    endcase
  endfunction

  function automatic gx_axi_w512_t make_w(w_burst_t burst);
    gx_axi_w512_t w;
    longint start;
    longint stop;
    beat_bytes(burst.txn, burst.beat, start, stop);
    for (int word = 0; word < 16; word++) w.data[word*32+:32] = $urandom();
    // Strobes above the port are ignored, so they get noise too
    w.strb = {$urandom(), $urandom()};
    for (int lane = 0; lane < PortBytes; lane++) begin
      longint x;
      x = start - start % PortBytes + lane;
      if (x < start || x >= stop) w.strb[lane] = 1'b0;
      else if (burst.txn.strobe_mode == 0) w.strb[lane] = 1'b1;
      else if (burst.txn.strobe_mode == 2) w.strb[lane] = percent(10);
      else w.strb[lane] = percent(50);
    end
    w.last = burst.beat == burst.txn.len;
    return w;
  endfunction

  function automatic void clear_state();
    ar_busy = 0;
    aw_busy = 0;
    w_busy = 0;
    aw_delay = 0;
    w_queue.delete();
    reads_out = 0;
    writes_out = 0;
    aw_taken = 0;
    w_bursts_taken = 0;
    req <= '0;
  endfunction

  // Next read: a queued one first, else a random one while the budget lasts
  function automatic bit next_read(output gx_txn_t txn);
    if (read_queue[Node].size() != 0) begin
      txn = read_queue[Node].pop_front();
      return 1;
    end
    if (random_reads[Node] > 0 && reads_out < max_reads_out) begin
      txn = random_txn(Node, Nodes, 0, PortBytes);
      random_reads[Node]--;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit next_write(output gx_txn_t txn);
    if (write_queue[Node].size() != 0) begin
      txn = write_queue[Node].pop_front();
      return 1;
    end
    if (random_writes[Node] > 0 && writes_out < max_writes_out) begin
      txn = random_txn(Node, Nodes, 1, PortBytes);
      random_writes[Node]--;
      return 1;
    end
    return 0;
  endfunction

  function automatic void present_ar();
    gx_txn_t txn;
    if (ar_busy || reads_out >= max_reads_out && read_queue[Node].size() == 0) return;
    if (!next_read(txn)) return;
    ar_txn = txn;
    ar_busy = 1;
    req.ar <= ax_of(txn);
    req.ar_valid <= 1'b1;
  endfunction

  // W beats of a burst may lead its AW by a few cycles
  function automatic void choose_aw();
    gx_txn_t txn;
    if (aw_busy || writes_out >= max_writes_out && write_queue[Node].size() == 0) return;
    if (!next_write(txn)) return;
    aw_txn = txn;
    aw_busy = 1;
    aw_delay = percent(w_lead_pct) ? $urandom_range(w_lead_max, 1) : 0;
    w_queue.push_back('{txn: txn, beat: 0});
  endfunction

  // Port handshakes, sampled at the clock edge
  function automatic void sample();
    int result;
    if (req.ar_valid && rsp.ar_ready) begin
      if (edges_since_reset <= 2) fail($sformatf("initiator %0d: AR taken %0d cycles after its reset",
                                                 Node, edges_since_reset));
      void'(model_request(ar_txn));
      ar_handshake_cycle[Node] = cycle;
      ar_accept_cycles[Node].push_back(cycle);
      reads_out++;
      ar_busy = 0;
      req.ar_valid <= 1'b0;
      progress_cycle = mesh_cycle;
    end
    if (req.aw_valid && rsp.aw_ready) begin
      if (edges_since_reset <= 2) fail($sformatf("initiator %0d: AW taken %0d cycles after its reset",
                                                 Node, edges_since_reset));
      void'(model_request(aw_txn));
      aw_accept_cycles[Node].push_back(cycle);
      aw_taken_now = 1;
      aw_taken++;
      writes_out++;
      aw_busy = 0;
      req.aw_valid <= 1'b0;
      progress_cycle = mesh_cycle;
    end
    if (req.w_valid && rsp.w_ready) begin
      if (edges_since_reset <= 2) fail($sformatf("initiator %0d: W taken %0d cycles after its reset",
                                                 Node, edges_since_reset));
      // The AW of this beat's burst is taken in this cycle at the latest
      if (aw_taken <= w_bursts_taken) begin
        fail($sformatf("initiator %0d: W beat %0d of burst %0d taken before its AW", Node,
                       w_queue[0].beat, w_bursts_taken));
      end
      result = gx_model_wbeat(Node, req.w.data, req.w.strb, int'(req.w.last), now_ps());
      model_check(result, $sformatf("initiator %0d W", Node));
      w_queue[0].beat++;
      if (req.w.last) begin
        void'(w_queue.pop_front());
        w_bursts_taken++;
      end
      w_busy = 0;
      req.w_valid <= 1'b0;
      progress_cycle = mesh_cycle;
    end
    if (rsp.r_valid && req.r_ready) begin
      if (PortBytes < 64 && (rsp.r.data >> (PortBytes * 8)) != '0) begin
        fail($sformatf("initiator %0d: RDATA above the %0d-byte port is not zero", Node, PortBytes));
      end
      result = gx_model_rbeat(Node, int'(rsp.r.id), rsp.r.data, int'(rsp.r.resp), int'(rsp.r.last));
      model_check(result, $sformatf("initiator %0d R", Node));
      if (rsp.r.last) begin
        reads_out--;
        reads_done[Node]++;
      end
      progress_cycle = mesh_cycle;
    end
    if (rsp.b_valid && req.b_ready) begin
      result = gx_model_bresp(Node, int'(rsp.b.id), int'(rsp.b.resp));
      model_check(result, $sformatf("initiator %0d B", Node));
      writes_out--;
      writes_done[Node]++;
      progress_cycle = mesh_cycle;
    end
  endfunction

  // Outputs for the next cycle
  function automatic void drive();
    if (!ar_busy && !percent(request_gap_pct)) present_ar();
    if (!aw_busy && !percent(request_gap_pct)) choose_aw();
    if (aw_busy && (!req.aw_valid || aw_back_to_back && aw_taken_now)) begin
      if (aw_delay == 0) begin
        req.aw <= ax_of(aw_txn);
        req.aw_valid <= 1'b1;
      end else begin
        aw_delay--;
      end
    end
    if (!w_busy && w_queue.size() != 0 && !w_hold[Node] && !percent(w_gap_pct)) begin
      req.w <= make_w(w_queue[0]);
      req.w_valid <= 1'b1;
      w_busy = 1;
    end
    req.r_ready <= !rready_hold[Node] && percent(rready_pct);
    req.b_ready <= !bready_hold[Node] && percent(bready_pct);
  endfunction

  // Outputs of the initiator port while its reset is held
  function automatic void check_quiet();
    if (rsp.ar_ready || rsp.aw_ready || rsp.w_ready || rsp.r_valid || rsp.b_valid) begin
      late_fail("initiator in reset", $sformatf("initiator %0d: READY or VALID high in reset (ar %0b aw %0b w %0b r %0b b %0b)",
                                                Node, rsp.ar_ready, rsp.aw_ready, rsp.w_ready,
                                                rsp.r_valid, rsp.b_valid));
    end
  endfunction

  // The reset falls at this edge, so its handshakes are counted and never reach the model
  function automatic void take_cut();
    cut_text = "";
    if (req.ar_valid && rsp.ar_ready) begin
      cut_requests.push_back(ar_txn);
      cut_sources.push_back(Node);
      cut_ar++;
      cut_text = {cut_text, $sformatf(" AR addr 0x%010h len %0d", ar_txn.addr, ar_txn.len)};
    end
    if (req.aw_valid && rsp.aw_ready) begin
      cut_requests.push_back(aw_txn);
      cut_sources.push_back(Node);
      cut_aw++;
      cut_text = {cut_text, $sformatf(" AW addr 0x%010h len %0d", aw_txn.addr, aw_txn.len)};
    end
    if (req.w_valid && rsp.w_ready) begin
      cut_w++;
      cut_w_tag = w_queue[0].txn.tag;
      cut_text = {cut_text, $sformatf(" W beat %0d of %0d of the write at 0x%010h", w_queue[0].beat,
                                      w_queue[0].txn.len + 1, w_queue[0].txn.addr)};
    end
  endfunction

  // AXI lets every payload take any value in reset. With reset_noise each one is inverted, so
  // that a register that samples it late sees every bit change.
  function automatic void enter_reset();
    gx_axi_req512_t held;
    held = '0;
    if (reset_noise) begin
      held.ar = ~req.ar;
      held.aw = ~req.aw;
      held.w = ~req.w;
    end
    clear_state();
    req <= held;
  endfunction

  initial begin
    cycle = 0;
    edges_since_reset = 0;
    clear_state();
    req = '0;
  end

  always @(negedge rst_n) enter_reset();

  // An access waiting at the release is presented in the first cycle after it
  always @(posedge rst_n) begin
    edges_since_reset = 0;
    present_ar();
  end

  always @(kick[Node]) begin
    if (rst_n) present_ar();
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      check_quiet();
    end else if (cut_init[Node]) begin
      cut_init[Node] = 0;
      take_cut();
    end else begin
      edges_since_reset++;
      aw_taken_now = 0;
      sample();
      drive();
    end
    manager_idle[Node] = idle();
  end

endmodule

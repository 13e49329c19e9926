// Per-node WREADY stall that a test sets: WREADY stays low under WVALID for the node's stated
// limit on every beat
package gx_tb_stall_pkg;
  bit w_stall[gx_tb_pkg::MaxNodes];
endpackage

// AXI subordinate at one target port: a memory kept by the model, with random latency,
// backpressure, reordering across IDs and injected error responses
module gx_tb_subordinate
  import gx_axi_pkg::*;
  import gx_tb_pkg::*;
#(
  parameter int Node = 0,
  parameter int PortBytes = 8,
  parameter int IdShare = 4
) (
  input  logic           clk,
  input  logic           rst_n,
  input  gx_axi_req512_t req,
  output gx_axi_rsp512_t rsp
);

  typedef struct {
    int     piece;
    int     id;
    int     len;
    bit     accepted;
    bit     w_done;
    int     beat;
    bit     started;
    bit     exokay;  // this job may answer EXOKAY, and then never an error
    int     resets;  // mesh resets before its AW was presented
    longint ready_cycle;
    longint limit_cycle;  // AR or WLAST handshake, for the stated limits
  } job_t;

  longint cycle;
  int     edges_since_reset;
  longint r_entered[$];  // port cycles of the R beats still counted in the crossing estimate
  real    r_credit;

  // Presented but not yet accepted requests
  bit     ar_seen;
  int     ar_piece;
  bit     aw_seen;
  int     aw_slot;

  // Jobs by slot, and per ID in order
  job_t   reads[int];
  job_t   writes[int];
  int     read_order[int][$];
  int     write_order[int][$];
  int     next_slot;
  int     w_order[$];  // write slots owed W beats, in AW order
  bit     w_mid_burst;
  int     fill_gap;     // WVALID low cycles in the current burst, cut by a mesh reset

  // Responses being presented
  bit     r_busy;
  int     r_slot;
  int     r_resp;
  int     r_current;  // burst the R channel is in, -1 between bursts
  bit     b_busy;
  int     b_slot;
  int     b_resp;
  int     stray_r_busy;  // 0 none, 1 logged by the test, 2 logged at its handshake
  int     stray_b_busy;

  // Cycles that each request channel has held READY low under VALID
  int     ar_low;
  int     aw_low;
  int     w_low;

  function automatic void clear_state();
    ar_seen = 0;
    aw_seen = 0;
    reads.delete();
    writes.delete();
    read_order.delete();
    write_order.delete();
    w_order.delete();
    w_mid_burst = 0;
    fill_gap = 0;
    r_busy = 0;
    r_current = -1;
    r_entered.delete();
    r_credit = 0.0;
    b_busy = 0;
    stray_r_busy = 0;
    stray_b_busy = 0;
    ar_low = 0;
    aw_low = 0;
    w_low = 0;
    rsp <= '0;
  endfunction

  function automatic int latency();
    return $urandom_range(latency_max, latency_min);
  endfunction

  // Response of one beat: forced, injected in the node's error window, or OKAY. A piece with both
  // error and EXOKAY beats would be counted once in one log kind or in both, which the
  // specification leaves open, so a job draws either kind but not both.
  function automatic int pick_resp(longint addr, bit exokay);
    int offset;
    if (force_resp[Node] >= 0) return force_resp[Node];
    if (exokay) return percent(25) ? RespExokay : RespOkay;
    offset = int'(addr & 64'hFFF);
    if (error_pct > 0 && offset >= error_low[Node] && offset < error_high[Node]
        && percent(error_pct)) begin
      return percent(50) ? RespSlverr : RespDecerr;
    end
    return RespOkay;
  endfunction

  function automatic void present_request(bit write);
    gx_axi_ax_t ax;
    int piece;
    int open_bursts;
    ax = write ? req.aw : req.ar;
    foreach (cut_requests[i]) begin
      if (cut_requests[i].write == write && ax.addr == cut_requests[i].addr[39:0]
          && ax.cache == cut_requests[i].cache && ax.prot == cut_requests[i].prot) begin
        fail($sformatf("target %0d: %s addr 0x%010h len %0d presented, whose handshake the reset of initiator %0d cut",
                       Node, write ? "AW" : "AR", ax.addr, ax.len, cut_sources[i]));
      end
    end
    piece = gx_model_tgt_req(Node, write, int'(ax.id), longint'(ax.addr), int'(ax.len),
                             int'(ax.size), int'(ax.burst), int'(ax.lock), int'(ax.cache),
                             int'(ax.prot), int'(ax.qos), now_ps());
    model_check(piece, $sformatf("target %0d %s", Node, write ? "AW" : "AR"));
    if (write) begin
      // A bulk AW waits for every earlier W burst, a WLAST taken in this cycle counting as done
      open_bursts = w_order.size();
      if (req.w_valid && rsp.w_ready && req.w.last) open_bursts--;
      if (int'(ax.id) < IdShare && open_bursts != 0) begin
        late_fail("bulk AW", $sformatf("target %0d: bulk AW id %0d addr 0x%0h presented while %0d earlier W bursts are open, the oldest (id %0d) at beat %0d of %0d",
                                      Node, ax.id, ax.addr, open_bursts, writes[w_order[0]].id,
                                      writes[w_order[0]].beat, writes[w_order[0]].len + 1));
      end
      writes[next_slot] = '{piece: piece, id: int'(ax.id), len: int'(ax.len), accepted: 0,
                            w_done: 0, beat: 0, started: 0, exokay: percent(exokay_pct),
                            resets: mesh_resets, ready_cycle: 0, limit_cycle: 0};
      aw_slot = next_slot;
      w_order.push_back(next_slot);
      aw_seen = 1;
    end else begin
      reads[next_slot] = '{piece: piece, id: int'(ax.id), len: int'(ax.len), accepted: 0,
                           w_done: 0, beat: 0, started: 0, exokay: percent(4 * exokay_pct),
                           resets: mesh_resets, ready_cycle: 0, limit_cycle: 0};
      ar_piece = next_slot;
      ar_seen = 1;
      ar_present_cycle[Node] = cycle;
      ar_present_count[Node]++;
    end
    next_slot++;
  endfunction

  // Port handshakes and presentations, sampled at the clock edge
  function automatic void sample();
    int result;

    if (req.aw_valid && !aw_seen) present_request(1);
    if (req.ar_valid && !ar_seen) present_request(0);

    // W beats belong to the oldest presented AW still owed beats
    if (req.w_valid && w_order.size() == 0) begin
      fail($sformatf("target %0d: W presented with no AW presented", Node));
    end
    // Beats back to back, except for a burst whose AW came before a mesh reset
    if (w_mid_burst && !req.w_valid && w_order.size() != 0
        && writes[w_order[0]].resets == mesh_resets) begin
      late_fail("W bubble", $sformatf("target %0d: WVALID dropped inside a burst", Node));
    end
    if (w_mid_burst && !req.w_valid && w_order.size() != 0
        && writes[w_order[0]].resets != mesh_resets) begin
      fill_gap++;
      if (fill_gap_limit >= 0 && fill_gap == fill_gap_limit + 1) begin
        late_fail("W fill gap", $sformatf("target %0d: WVALID low for %0d cycles inside a burst cut by the mesh reset, at most %0d allowed",
                                          Node, fill_gap, fill_gap_limit));
      end
    end
    if (PortBytes < 64 && req.w_valid && ((req.w.data >> (PortBytes * 8)) != '0
                                          || (req.w.strb >> PortBytes) != '0)) begin
      fail($sformatf("target %0d: WDATA or WSTRB above the %0d-byte port is not zero", Node,
                     PortBytes));
    end

    if (req.w_valid && rsp.w_ready) begin
      int slot;
      slot = w_order[0];
      result = gx_model_tgt_wbeat(writes[slot].piece, req.w.data, req.w.strb, int'(req.w.last));
      model_check(result, $sformatf("target %0d W", Node));
      writes[slot].beat++;
      w_mid_burst = !req.w.last;
      if (req.w.last) fill_gap = 0;
      if (req.w.last) begin
        writes[slot].w_done = 1;
        writes[slot].limit_cycle = cycle;
        if (writes[slot].id >= IdShare) crit_wlast_cycle[Node].push_back(mesh_cycle);
        writes[slot].ready_cycle = cycle + longint'(latency());
        void'(w_order.pop_front());
      end
      progress_cycle = mesh_cycle;
    end
    if (req.aw_valid && rsp.aw_ready) begin
      writes[aw_slot].accepted = 1;
      write_order[writes[aw_slot].id].push_back(aw_slot);
      aw_seen = 0;
      progress_cycle = mesh_cycle;
    end
    if (req.ar_valid && rsp.ar_ready) begin
      reads[ar_piece].accepted = 1;
      reads[ar_piece].ready_cycle = cycle + longint'(latency());
      reads[ar_piece].limit_cycle = cycle;
      read_order[reads[ar_piece].id].push_back(ar_piece);
      ar_seen = 0;
      progress_cycle = mesh_cycle;
    end

    if (rsp.r_valid && req.r_ready) begin
      if (stray_r_busy != 0) begin
        if (stray_r_busy == 2) gx_model_stray(Node, 0);
        stray_r_busy = 0;
      end else begin
        result = gx_model_tgt_rbeat(reads[r_slot].piece, reads[r_slot].beat, r_resp,
                                    int'(rsp.r.last), now_ps());
        model_check(result, $sformatf("target %0d R", Node));
        reads[r_slot].beat++;
        if (rsp.r.last) begin
          check_time("read", reads[r_slot].id, cycle - reads[r_slot].limit_cycle, read_time_limit[Node]);
          void'(read_order[reads[r_slot].id].pop_front());
          reads.delete(r_slot);
          r_current = -1;
        end
      end
      r_busy = 0;
      progress_cycle = mesh_cycle;
    end
    if (rsp.b_valid && req.b_ready) begin
      if (stray_b_busy != 0) begin
        if (stray_b_busy == 2) gx_model_stray(Node, 1);
        stray_b_busy = 0;
      end else begin
        result = gx_model_tgt_bresp(writes[b_slot].piece, b_resp, now_ps());
        model_check(result, $sformatf("target %0d B", Node));
        void'(write_order[writes[b_slot].id].pop_front());
        writes.delete(b_slot);
      end
      b_busy = 0;
      progress_cycle = mesh_cycle;
    end

    count_low(req.ar_valid, rsp.ar_ready, ar_low, "AR");
    count_low(req.aw_valid, rsp.aw_ready, aw_low, "AW");
    count_low(req.w_valid, rsp.w_ready, w_low, "W");

    // A registered READY may rise one edge after the port leaves reset. RREADY may drop at a port
    // clocked above the mesh once the 16-beat R crossing can be nearly full. The port side sees
    // the mesh side's reads up to three port cycles late, so we allow the drop at 13 beats.
    if (rready_drain[Node] >= 0.0) begin
      if (rsp.r_valid && req.r_ready) r_entered.push_back(cycle);
      r_credit += rready_drain[Node];
      if (r_credit > 1.0) r_credit = 1.0;
      if (r_credit >= 1.0 && r_entered.size() != 0 && cycle - r_entered[0] >= rready_lag[Node]) begin
        void'(r_entered.pop_front());
        r_credit -= 1.0;
      end
    end
    // A flood of stray responses needs more room than the port reserves, so READY may drop then
    if (edges_since_reset > 3 && !stray_flood
        && (!req.b_ready || !req.r_ready && !(rready_drain[Node] >= 0.0 && r_entered.size() >= 13))) begin
      late_fail("RREADY BREADY", $sformatf("target %0d: RREADY %0b BREADY %0b at edge %0d after reset, R crossing estimate %0d beats",
                                           Node, req.r_ready, req.b_ready, edges_since_reset,
                                           r_entered.size()));
    end
  endfunction

  function automatic void count_low(logic valid, logic ready, inout int low, input string channel);
    low = valid && !ready ? low + 1 : 0;
    if (ready_limit[Node] >= 0 && low > ready_limit[Node]) begin
      late_fail("subordinate limit", $sformatf("target %0d: %sREADY low for %0d cycles under VALID, the stated limit is %0d",
                                               Node, channel, low, ready_limit[Node]));
    end
  endfunction

  // Critical jobs only, whose port IDs are the upper half
  function automatic void check_time(string kind, int id, longint taken, int limit);
    if (limit < 0 || id < IdShare) return;
    if (taken > longint'(limit)) begin
      late_fail("subordinate limit", $sformatf("target %0d: critical %s id %0d took %0d cycles, the stated limit is %0d",
                                               Node, kind, id, taken, limit));
    end
  endfunction

  // Under crit_first a critical job goes ahead of every bulk one
  function automatic void keep_critical(bit write, ref int slots[$]);
    int critical[$];
    if (!crit_first) return;
    foreach (slots[i]) begin
      if ((write ? writes[slots[i]].id : reads[slots[i]].id) >= IdShare) critical.push_back(slots[i]);
    end
    if (critical.size() != 0) slots = critical;
  endfunction

  function automatic bit at_limit(int low);
    return ready_limit[Node] >= 0 && low >= ready_limit[Node];
  endfunction

  // Front jobs of every ID that may respond now
  function automatic void ready_reads(output int slots[$]);
    slots.delete();
    foreach (read_order[id]) begin
      int slot;
      if (read_order[id].size() == 0) continue;
      slot = read_order[id][0];
      if (reads[slot].ready_cycle <= cycle) slots.push_back(slot);
    end
  endfunction

  function automatic void ready_writes(output int slots[$]);
    slots.delete();
    foreach (write_order[id]) begin
      int slot;
      if (write_order[id].size() == 0) continue;
      slot = write_order[id][0];
      if (writes[slot].w_done && writes[slot].ready_cycle <= cycle) slots.push_back(slot);
    end
  endfunction

  function automatic void drive_r();
    int slots[$];
    gx_axi_r512_t r;
    bit [511:0] data;
    int slot;
    if (!r_busy && stray_r_count[Node] > 0) begin
      r = '0;
      r.id = 8'($urandom_range(255));
      r.last = 1'b1;
      stray_r_count[Node]--;
      stray_r_busy = 2;
      r_busy = 1;
      rsp.r <= r;
      rsp.r_valid <= 1'b1;
      return;
    end
    if (r_busy || response_hold[Node] || percent(r_gap_pct)) return;
    if (stray_r[Node] >= 0) begin
      r = '0;
      r.id = 8'(stray_r[Node]);
      r.last = 1'b1;
      stray_r[Node] = -1;
      stray_r_busy = 1;
      r_busy = 1;
      rsp.r <= r;
      rsp.r_valid <= 1'b1;
      return;
    end
    // Stay in the current burst unless interleaving is drawn
    slot = -1;
    if (crit_first && (r_current < 0 || reads[r_current].id < IdShare)) begin
      ready_reads(slots);
      keep_critical(0, slots);
      if (slots.size() != 0 && reads[slots[0]].id >= IdShare) r_current = slots[0];
    end
    if (r_current >= 0 && !percent(interleave_pct)) begin
      slot = r_current;
    end else begin
      ready_reads(slots);
      keep_critical(0, slots);
      if (slots.size() == 0) return;
      slot = slots[$urandom_range(slots.size() - 1)];
    end
    if (!reads[slot].started) begin
      model_check(gx_model_tgt_serve(reads[slot].piece), $sformatf("target %0d serve", Node));
      reads[slot].started = 1;
    end
    r_current = slot;
    r_slot = slot;
    gx_model_tgt_rdata(reads[slot].piece, reads[slot].beat, data);
    r_resp = pick_resp(gx_model_tgt_beat_addr(reads[slot].piece, reads[slot].beat),
                       reads[slot].exokay);
    // Lanes above the port are ignored, so they carry noise
    for (int word = PortBytes / 4; word < 16; word++) data[word*32+:32] = $urandom();
    r.id = 8'(reads[slot].id);
    r.data = data;
    r.resp = 2'(r_resp);
    r.last = reads[slot].beat == reads[slot].len;
    r_busy = 1;
    rsp.r <= r;
    rsp.r_valid <= 1'b1;
  endfunction

  function automatic void drive_b();
    int slots[$];
    gx_axi_b_t b;
    int slot;
    if (!b_busy && stray_b_count[Node] > 0) begin
      b.id = 8'($urandom_range(255));
      b.resp = 2'(RespOkay);
      stray_b_count[Node]--;
      stray_b_busy = 2;
      b_busy = 1;
      rsp.b <= b;
      rsp.b_valid <= 1'b1;
      return;
    end
    if (b_busy || response_hold[Node] || percent(r_gap_pct)) return;
    if (stray_b[Node] >= 0) begin
      b.id = 8'(stray_b[Node]);
      b.resp = 2'(RespOkay);
      stray_b[Node] = -1;
      stray_b_busy = 1;
      b_busy = 1;
      rsp.b <= b;
      rsp.b_valid <= 1'b1;
      return;
    end
    ready_writes(slots);
    keep_critical(1, slots);
    if (slots.size() == 0) return;
    slot = slots[$urandom_range(slots.size() - 1)];
    check_time("write", writes[slot].id, cycle + 1 - writes[slot].limit_cycle, write_time_limit[Node]);
    b_resp = pick_resp(gx_model_tgt_beat_addr(writes[slot].piece, 0), writes[slot].exokay);
    model_check(gx_model_tgt_commit(writes[slot].piece, b_resp), $sformatf("target %0d commit",
                                                                           Node));
    b_slot = slot;
    b.id = 8'(writes[slot].id);
    b.resp = 2'(b_resp);
    b_busy = 1;
    rsp.b <= b;
    rsp.b_valid <= 1'b1;
  endfunction

  function automatic void drive();
    rsp.ar_ready <= !ready_hold[Node] && !ar_ready_hold[Node] && (percent(ar_ready_pct) || at_limit(ar_low));
    rsp.aw_ready <= !ready_hold[Node] && (percent(aw_ready_pct) || at_limit(aw_low));
    if (gx_tb_stall_pkg::w_stall[Node] && ready_limit[Node] >= 0) begin
      rsp.w_ready <= !ready_hold[Node] && at_limit(w_low);
    end else begin
      rsp.w_ready <= !ready_hold[Node] && (percent(w_ready_pct) || at_limit(w_low));
    end
    if (!rsp.r_valid || req.r_ready) rsp.r_valid <= 1'b0;
    if (!rsp.b_valid || req.b_ready) rsp.b_valid <= 1'b0;
    drive_r();
    drive_b();
  endfunction

  // Outputs of the target port while its reset is held
  function automatic void check_quiet();
    if (req.ar_valid || req.aw_valid || req.w_valid || req.r_ready || req.b_ready) begin
      late_fail("target in reset", $sformatf("target %0d: VALID or READY high in reset (ar %0b aw %0b w %0b rready %0b bready %0b)",
                                             Node, req.ar_valid, req.aw_valid, req.w_valid,
                                             req.r_ready, req.b_ready));
    end
  endfunction

  // The reset falls at this edge, so its R beat and B are counted and never reach the model
  function automatic void take_cut();
    cut_text = "";
    if (rsp.r_valid && req.r_ready && stray_r_busy == 0) begin
      cut_r++;
      cut_text = $sformatf(" R beat %0d of %0d (RID %0d)", reads[r_slot].beat, reads[r_slot].len + 1,
                           reads[r_slot].id);
    end
    if (rsp.b_valid && req.b_ready && stray_b_busy == 0) begin
      cut_b++;
      cut_text = {cut_text, $sformatf(" B (BID %0d)", writes[b_slot].id)};
    end
  endfunction

  function automatic void enter_reset();
    gx_axi_rsp512_t held;
    held = '0;
    if (reset_noise) begin
      held.r = ~rsp.r;
      held.b = ~rsp.b;
    end
    clear_state();
    rsp <= held;
  endfunction

  initial begin
    cycle = 0;
    edges_since_reset = 0;
    next_slot = 0;
    clear_state();
    rsp = '0;
  end

  always @(negedge rst_n) enter_reset();

  always @(posedge rst_n) edges_since_reset = 0;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      check_quiet();
    end else if (cut_tgt[Node]) begin
      cut_tgt[Node] = 0;
      take_cut();
    end else begin
      edges_since_reset++;
      sample();
      drive();
    end
    subordinate_idle[Node] = reads.size() == 0 && writes.size() == 0 && !ar_seen && !aw_seen
                             && !r_busy && !b_busy;
  end

endmodule

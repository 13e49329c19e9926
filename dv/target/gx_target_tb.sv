// Target network interface testbench
module gx_target_tb;
  import gx_pkg::*;
  import gx_target_env_pkg::*;

`ifdef GX_LARGE
  typedef gx_axi_pkg::gx_axi_req256_t axi_req_t;
  typedef gx_axi_pkg::gx_axi_rsp256_t axi_rsp_t;
`else
  typedef gx_axi_pkg::gx_axi_req128_t axi_req_t;
  typedef gx_axi_pkg::gx_axi_rsp128_t axi_rsp_t;
`endif
  typedef gx_axi_pkg::gx_axi_ax_t ax_t;

  localparam int HalfPeriod = 5;
  // An entry may stay taken for a few cycles after its last response packet has left
  localparam int FreeMargin = 4;
  // A stream may read this many beats ahead of the local input, and their
  // slots may already be free, so the staging bounds leave them out.
  localparam int PrefetchMargin = 3;
  localparam int StallLimit = 20000;
  // A write piece that waits only for a tracker gets the target's one-cycle
  // zero-load stage after the BRESP that frees it. The response is taken in
  // at one edge and AWVALID is registered at the next.
  localparam int WakeCycles = 2;
  localparam longint PageBase = 40'h10_0000_0000 >> 12;

  // DUT ports
  logic clk;
  logic rst_n;
  gx_flit_ctl_t ej_ctl;
  payload_t ej_payload;
  logic [NumVcs-1:0] ej_credit;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic [TimestampWidth-1:0] timestamp;
  logic [1:0] inj_valid;
  gx_flit_ctl_t [1:0] inj_ctl;
  logic [1:0][PayloadBits-1:0] inj_payload;
  logic [1:0] inj_ready;
  gx_err_t err;
  logic [1:0] err_unknown;
  logic ep_in_reset;
  logic ar_room;
  logic aw_room;
  logic r_made;
  logic b_made;

  gx_target #(
    .Cfg(Cfg),
    .PortWidth(gx_ep_width_e'(Cfg.TgtWidth[TgtNode])),
    .MyX(TgtX),
    .MyY(TgtY),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) dut (
    .clk,
    .rst_n,
    .ej_ctl,
    .ej_payload,
    .ej_credit,
    .axi_req,
    .axi_rsp,
    .r_made,
    .b_made,
    .ep_in_reset,
    .ar_room,
    .aw_room,
    .timestamp,
    .inj_valid,
    .inj_ctl,
    .inj_payload,
    .inj_ready,
    .err,
    .err_unknown
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // The local link takes at most one flit a cycle, from a stream that presents one
  logic [1:0] inj_allow;
  logic inj_prefer;

  always_comb begin
    inj_ready = 2'b00;
    if (inj_allow[1] && inj_valid[1] && (inj_prefer || !(inj_allow[0] && inj_valid[0])))
      inj_ready[1] = 1'b1;
    else if (inj_allow[0] && inj_valid[0])
      inj_ready[0] = 1'b1;
  end

  // Knobs
  string test_name;
  longint cycle_limit;
  int gap_percent;
  int ar_ready_percent;
  int aw_ready_percent;
  int w_ready_percent;
  int room_percent;
  // The subordinate takes an AW only after the last W beat of its burst
  bit aw_after_wlast;
  int r_valid_percent;
  int b_valid_percent;
  int inj_ready_percent[2];
  int stick_percent;
  int latency_min;
  int latency_max;
  int err_per_mille;
  int exokay_per_mille;
  int unknown_per_mille;
  int unsigned err_salt;
  logic [1:0] err_override[longint];
  bit hold_r[int];
  bit hold_b[int];
  int b_let[int];
  // A waiting critical packet is sent right after a data flit of VC 1
  bit crit_after_data;

  // Random traffic
  int bursts_left;
  int start_percent[2];
  int write_percent;
  int long_percent;
  int lids_used;
  int pages_used;
  int sources[$];

  // Sources as the initiators see them
  int rd_tags[Nodes][$];
  int wr_tags[Nodes][$];
  int pair_units[Nodes][2][Lids];
  bit pair_crit[Nodes][2][Lids];
  tgt_piece stream_queue[Nodes][2][2][$];
  int units_open;
  int serial;

  // Network side
  longint now;
  tgt_piece vc_queue[2][$];
  tgt_piece net_packet[2];
  int net_flit[2];
  int credits[2];
  longint flits_sent[2];
  longint credits_back[2];
  int vc_on_link;
  bit vc1_data_last;
  bit credit_log_on;
  bit credit_log[2][longint];
  tgt_piece ej_fifo[2][$];
  tgt_piece waiting_reads[2][$];
  tgt_piece waiting_writes[2][$];
  tgt_piece writes_held[$];

  // Return-ID tables
  int entry_units[Tables][Share];
  int entry_axi[Tables][Share];
  int entry_owner[Tables][Share];
  longint entry_free_at[Tables][Share];
  int pair_axi[Tables][Nodes][Lids];
  int pair_entry[Tables][Nodes][Lids];

  // Subordinate
  byte unsigned mem[addr_t];
  bit ar_shown;
  ax_t ar_snap;
  tgt_piece ar_piece;
  bit aw_shown;
  ax_t aw_snap;
  tgt_piece aw_piece;
  bit w_shown;
  data_t w_snap_data;
  strb_t w_snap_strb;
  logic w_snap_last;
  bit w_more;
  tgt_piece w_order[$];
  tgt_piece sub_reads[int][$];
  tgt_piece sub_writes[int][$];
  bit r_busy;
  bit r_bogus;
  tgt_piece r_piece;
  int r_last_id;
  bit b_busy;
  bit b_bogus;
  tgt_piece b_piece;
  tgt_piece ar_log[$];
  tgt_piece aw_log[$];
  tgt_piece w_log[$];
  tgt_unit reads_held[$];
  int writes_out[2];

  // Local input
  bit inj_shown[2];
  payload_t inj_snap[2];
  gx_flit_ctl_t inj_ctl_snap[2];
  longint inj_shown_at[2];
  bit inj_more[2];
  tgt_unit inj_unit[2];
  int inj_flit[2];
  tgt_unit answers[int];

  // Error events
  tgt_err_owed errs_owed[$];

  // Port reset as the converter reports it: the port is down for a while, and
  // ep_in_reset stays high until every request taken before or during it has
  // been answered with a made-up SLVERR
  bit port_down;
  bit answering;
  longint er_first;
  longint er_last;
  bit r_made_now;
  bit b_made_now;
  int dropped_writes;
  int made_answers;
  // Units whose return-ID entry the testbench cannot know, because no piece of
  // theirs was presented, and the cycle until which entries may still be held
  int loose_units;
  longint loose_until;
  bit hidden_allowed;
  tgt_unit open_writes[int];

  // Statistics
  longint last_progress;
  int reset_cycles;
  int live_cycles;
  int pieces_seen[2][2];
  int units_done;
  int err_events;
  int unknown_ids;
  int r_interleaved;
  int beat_form_seen;
  int bulk_beats_peak;
  int table_peak[Tables];
  int wr_staged_peak[2];
  int writes_out_peak[2];

  function automatic void fail(string msg);
    $fatal(1, "cycle %0d: %s", now, msg);
  endfunction

  function automatic int unsigned mix(longint unsigned v);
    v = v ^ (v >> 33);
    v = v * 64'hff51afd7ed558ccd;
    v = v ^ (v >> 33);
    v = v * 64'hc4ceb9fe1a85ec53;
    v = v ^ (v >> 33);
    return v[31:0];
  endfunction

  function automatic data_t random_data();
    data_t d;
    for (int i = 0; i < FlitBits / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  function automatic payload_t random_payload();
    payload_t d;
    for (int i = 0; i < PayloadBits / 8; i++) d[8*i+:8] = 8'($urandom);
    return d;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int pick_latency();
    return $urandom_range(latency_max, latency_min);
  endfunction

  function automatic int resp_key(int src, bit write, int tag);
    return src * 256 + (write ? int'(MsgWriteResp) : int'(MsgReadResp)) * 64 + tag;
  endfunction

  function automatic int table_of(bit write, bit crit);
    return 2 * int'(write) + int'(crit);
  endfunction

  // Subordinate response code of the 64-byte block holding an address
  function automatic logic [1:0] resp_at(addr_t a);
    longint block = longint'(a >> 6);
    int unsigned h;
    if (err_override.exists(block)) return err_override[block];
    h = mix(longint'(block) ^ longint'(err_salt)) % 1000;
    if (h < err_per_mille / 2) return SlvErr;
    if (h < err_per_mille) return DecErr;
    if (h < err_per_mille + exokay_per_mille) return ExOkay;
    return Okay;
  endfunction

  function automatic byte unsigned mem_read(addr_t a);
    if (mem.exists(a)) return mem[a];
    return 8'(mix(longint'(a)));
  endfunction

  // Model reset: everything in flight is gone
  task automatic clear_model();
    for (int s = 0; s < Nodes; s++) begin
      rd_tags[s].delete();
      wr_tags[s].delete();
      for (int t = 0; t < Tags; t++) begin
        rd_tags[s].push_back(t);
        wr_tags[s].push_back(t);
      end
      for (int d = 0; d < 2; d++)
        for (int l = 0; l < Lids; l++) begin
          pair_units[s][d][l] = 0;
          pair_crit[s][d][l] = 0;
          stream_queue[s][d][0].delete();
          stream_queue[s][d][1].delete();
        end
    end
    for (int t = 0; t < Tables; t++) begin
      for (int e = 0; e < Share; e++) begin
        entry_units[t][e] = 0;
        entry_axi[t][e] = 0;
        entry_owner[t][e] = -1;
        entry_free_at[t][e] = -1;
      end
      for (int s = 0; s < Nodes; s++)
        for (int l = 0; l < Lids; l++) begin
          pair_axi[t][s][l] = 0;
          pair_entry[t][s][l] = -1;
        end
    end
    units_open = 0;
    bursts_left = 0;
    for (int v = 0; v < 2; v++) begin
      vc_queue[v].delete();
      net_packet[v] = null;
      net_flit[v] = 0;
      credits[v] = Depth;
      flits_sent[v] = 0;
      credits_back[v] = 0;
      ej_fifo[v].delete();
      waiting_reads[v].delete();
      waiting_writes[v].delete();
      inj_shown[v] = 0;
      inj_more[v] = 0;
      inj_unit[v] = null;
      inj_flit[v] = 0;
    end
    vc_on_link = -1;
    writes_held.delete();
    ar_shown = 0;
    aw_shown = 0;
    w_shown = 0;
    w_more = 0;
    w_order.delete();
    sub_reads.delete();
    sub_writes.delete();
    r_busy = 0;
    b_busy = 0;
    r_last_id = -1;
    writes_out = '{0, 0};
    reads_held.delete();
    port_down = 0;
    answering = 0;
    hidden_allowed = 0;
    open_writes.delete();
    loose_units = 0;
    loose_until = 0;
    er_first = -1;
    er_last = -1;
    answers.delete();
    errs_owed.delete();
    hold_r.delete();
    hold_b.delete();
    b_let.delete();
    mem.delete();
  endtask

  task automatic default_knobs();
    gap_percent = 20;
    ar_ready_percent = 70;
    aw_ready_percent = 70;
    w_ready_percent = 80;
    room_percent = 100;
    aw_after_wlast = 0;
    crit_after_data = 0;
    r_valid_percent = 80;
    b_valid_percent = 80;
    inj_ready_percent[0] = 80;
    inj_ready_percent[1] = 80;
    stick_percent = 60;
    latency_min = 1;
    latency_max = 30;
    err_per_mille = 0;
    exokay_per_mille = 0;
    unknown_per_mille = 0;
    err_salt = $urandom;
    err_override.delete();
    start_percent[0] = 30;
    start_percent[1] = 70;
    write_percent = 50;
    long_percent = 10;
    lids_used = Lids;
    pages_used = 64;
    sources.delete();
    for (int s = 0; s < Nodes; s++) sources.push_back(s);
  endtask

  // ------------------------------------------------------------------
  // Traffic

  function automatic int free_tags(int src, bit write);
    return write ? wr_tags[src].size() : rd_tags[src].size();
  endfunction

  // Build the pieces of one manager burst and claim its tags
  function automatic void make_burst(int src, int lid, bit write, bit crit, addr_t a, int s,
                                     int len, logic [1:0] kind, ref tgt_piece pieces[$]);
    tgt_piece cut[$];
    tgt_unit unit;
    logic [3:0] cache = 4'($urandom);
    logic [2:0] prot = 3'($urandom);
    logic [3:0] qos = 4'($urandom);
    int wtag;
    split_burst(a, s, len, kind, cut);
    if (write) wtag = wr_tags[src].pop_front();
    foreach (cut[k]) begin
      tgt_piece p = cut[k];
      if (write && k == 0 || !write) begin
        unit = new;
        unit.src = src;
        unit.lid = lid;
        unit.write = write;
        unit.crit = crit;
        unit.tag = write ? wtag : rd_tags[src].pop_front();
        unit.pieces = write ? cut.size() : 1;
        unit.entry = -1;
        unit.table_index = table_of(write, crit);
        if (write) open_writes[resp_key(src, write, unit.tag)] = unit;
        unit.merged = Okay;
        unit.serial = serial++;
        units_open++;
        pair_units[src][write][lid]++;
      end
      p.unit = unit;
      unit.members.push_back(p);
      p.src = src;
      p.lid = lid;
      p.tag = unit.tag;
      p.write = write;
      p.crit = crit;
      p.first = k == 0;
      p.last = k == cut.size() - 1;
      p.cache = cache;
      p.prot = prot;
      p.qos = qos;
      p.stamp = 16'($urandom);
      p.axi_id = -1;
      p.serial = serial++;
      p.head = request_head(p, random_payload());
      axi_form(p);
      if (write) begin
        for (int j = 0; j < p.beats; j++) begin
          addr_t lo, hi;
          data_t d = random_data();
          strb_t st = '0;
          beat_range(p, j, lo, hi);
          for (addr_t x = lo; x < hi; x++)
            if ($urandom_range(99) < 85) st[x%FlitBytes] = 1'b1;
          p.wdata.push_back(d);
          p.wstrb.push_back(st);
        end
      end
      pieces.push_back(p);
    end
    pair_crit[src][write][lid] = crit;
  endfunction

  function automatic void random_shape(output addr_t a, output int s, output int len,
                                       output logic [1:0] kind);
    int r = $urandom_range(99);
    int z;
    longint page = PageBase + $urandom_range(pages_used - 1);
    longint off;
    s = $urandom_range(6);
    z = 1 << s;
    kind = r < 60 ? BurstIncr : r < 80 ? BurstWrap : BurstFixed;
    if (kind == BurstWrap) len = (2 << $urandom_range(3)) - 1;
    else if (kind == BurstFixed) len = $urandom_range(15);
    else len = chance(long_percent) ? $urandom_range(63, 16) : $urandom_range(15);
    if (kind == BurstIncr && (len + 1) * z > 4096) len = 4096 / z - 1;
    if (kind == BurstIncr) off = z * $urandom_range(4096 / z - (len + 1)) + $urandom_range(z - 1);
    else if (kind == BurstWrap) off = z * $urandom_range(4096 / z - 1);
    else off = $urandom_range(4095);
    a = addr_t'((page << 12) + off);
  endfunction

  // Start a random burst on stream (src, write, crit), if a pair and tags allow
  function automatic bit random_burst(int src, bit write, bit crit);
    int lids[$];
    int lid;
    addr_t a;
    int s;
    int len;
    logic [1:0] kind;
    tgt_piece cut[$];
    tgt_piece pieces[$];
    for (int l = 0; l < lids_used; l++)
      if (pair_units[src][write][l] == 0 || pair_crit[src][write][l] == crit) lids.push_back(l);
    if (lids.size() == 0) return 0;
    lid = lids[$urandom_range(lids.size() - 1)];
    random_shape(a, s, len, kind);
    split_burst(a, s, len, kind, cut);
    if (free_tags(src, write) < (write ? 1 : cut.size())) return 0;
    make_burst(src, lid, write, crit, a, s, len, kind, pieces);
    foreach (pieces[k]) stream_queue[src][write][crit].push_back(pieces[k]);
    return 1;
  endfunction

  // Next random packet on a VC: a later piece of a burst in progress or a new burst
  function automatic void generate_packet(int vc);
    bit crit = vc == 0;
    int ready[$];
    int fresh[$];
    int pick;
    int src;
    bit write;
    foreach (sources[i]) begin
      int src_node = sources[i];
      bit dir = chance(write_percent);
      for (int d = 0; d < 2; d++)
        if (stream_queue[src_node][d][crit].size() > 0) ready.push_back(2 * src_node + d);
      if (bursts_left > 0 && stream_queue[src_node][dir][crit].size() == 0)
        fresh.push_back(2 * src_node + dir);
    end
    if (ready.size() > 0 && (fresh.size() == 0 || chance(50))) begin
      pick = ready[$urandom_range(ready.size() - 1)];
    end else if (fresh.size() > 0 && chance(start_percent[vc])) begin
      pick = fresh[$urandom_range(fresh.size() - 1)];
      if (!random_burst(pick / 2, pick % 2, crit)) return;
      bursts_left--;
    end else begin
      return;
    end
    src = pick / 2;
    write = pick % 2;
    vc_queue[vc].push_back(stream_queue[src][write][crit].pop_front());
  endfunction

  function automatic bit streams_empty();
    for (int s = 0; s < Nodes; s++)
      for (int d = 0; d < 2; d++)
        if (stream_queue[s][d][0].size() > 0 || stream_queue[s][d][1].size() > 0) return 0;
    return 1;
  endfunction

  function automatic void send(ref tgt_piece pieces[$]);
    foreach (pieces[k]) vc_queue[pieces[k].crit ? 0 : 1].push_back(pieces[k]);
  endfunction

  // ------------------------------------------------------------------
  // Network: request packets into the ejection port

  function automatic void take_credits();
    for (int v = 0; v < 2; v++) begin
      if (!ej_credit[v]) continue;
      if (credit_log_on) credit_log[v][now] = 1;
      credits_back[v]++;
      if (credits_back[v] > flits_sent[v] - (vc_on_link == v ? 1 : 0))
        fail($sformatf("credit on VC %0d for a flit that has not reached the target", v));
      credits[v]++;
      if (credits[v] > Depth) fail($sformatf("VC %0d credit count above VcDepth", v));
      begin
        tgt_piece p = ej_fifo[v].pop_front();
        p.flits_out++;
        if (p.write && p.flits_out == 1) writes_held.push_back(p);
        if (p.flits_out == (p.write ? p.beats + 1 : 1)) p.staged_cycle = now;
      end
      last_progress = now;
    end
    if (ej_credit[3:2] != 2'b00) fail("target raised a credit on VC 2 or 3");
  endfunction

  function automatic void drive_network();
    int choices[$];
    int v;
    tgt_piece p;
    gx_flit_ctl_t ctl;
    payload_t flit;
    for (int c = 0; c < 2; c++)
      if (net_packet[c] == null && vc_queue[c].size() == 0) generate_packet(c);
    for (int c = 0; c < 2; c++) begin
      if (net_packet[c] != null && credits[c] > 0) choices.push_back(c);
      else if (net_packet[c] == null && vc_queue[c].size() > 0 && credits[c] == Depth) choices.push_back(c);
    end
    vc_on_link = -1;
    if (choices.size() == 0 || chance(gap_percent)) begin
      ej_ctl <= '0;
      ej_payload <= '0;
      vc1_data_last = 0;
      return;
    end
    v = choices[$urandom_range(choices.size() - 1)];
    if (crit_after_data && vc1_data_last && choices[0] == 0) v = 0;
    if (net_packet[v] == null) begin
      net_packet[v] = vc_queue[v].pop_front();
      net_flit[v] = 0;
    end
    p = net_packet[v];
    ctl.valid = 1'b1;
    ctl.vc = gx_vc_t'(v);
    ctl.head = net_flit[v] == 0;
    ctl.tail = !p.write || net_flit[v] == p.beats;
    if (net_flit[v] == 0) begin
      flit = p.head;
      p.head_cycle = now + 1;
      if (p.write) waiting_writes[p.crit].push_back(p);
      else waiting_reads[p.crit].push_back(p);
    end else begin
      flit = {p.wstrb[net_flit[v]-1], p.wdata[net_flit[v]-1]};
    end
    if (ctl.tail) begin
      p.tail_cycle = now + 1;
      net_packet[v] = null;
    end else begin
      net_flit[v]++;
    end
    vc1_data_last = v == 1 && !ctl.head;
    ej_fifo[v].push_back(p);
    credits[v]--;
    flits_sent[v]++;
    vc_on_link = v;
    ej_ctl <= ctl;
    ej_payload <= flit;
  endfunction

  // ------------------------------------------------------------------
  // Return-ID tables: the ID of a piece at its first presentation

  function automatic void claim_id(tgt_piece p, int id);
    tgt_unit u = p.unit;
    int t = u.table_index;
    int e = id % Share;
    int pair = p.src * Lids + p.lid;
    int prev;
    bit reuse;
    if (id >= 2 * Share || id / Share != int'(p.crit))
      fail($sformatf("piece %0d (src %0d lid %0d crit %0d) presented with AXI ID %0d", p.serial,
                     p.src, p.lid, p.crit, id));
    p.axi_id = id;
    if (u.entry >= 0) begin
      if (e != u.entry)
        fail($sformatf("later piece of a write burst uses AXI ID %0d, its burst has entry %0d",
                       id, u.entry));
      return;
    end
    prev = pair_entry[t][p.src][p.lid];
    if (pair_axi[t][p.src][p.lid] > 0) begin
      if (e != prev)
        fail($sformatf("pair (%0d, %0d) in table %0d has ID entry %0d in flight, new piece uses %0d",
                       p.src, p.lid, t, prev, e));
    end else begin
      if (entry_axi[t][e] > 0 && entry_owner[t][e] != pair)
        fail($sformatf("entry %0d of table %0d given to pair (%0d, %0d) while pair %0d has it in flight",
                       e, t, p.src, p.lid, entry_owner[t][e]));
      reuse = e == prev && (entry_units[t][e] > 0 || entry_free_at[t][e] >= p.head_cycle);
      if (!reuse && loose_units == 0 && now > loose_until)
        for (int k = 0; k < e; k++)
          if (entry_units[t][k] == 0 && entry_free_at[t][k] < p.head_cycle)
            fail($sformatf("pair (%0d, %0d) took entry %0d of table %0d while entry %0d was free",
                           p.src, p.lid, e, t, k));
    end
    u.entry = e;
    entry_units[t][e]++;
    entry_axi[t][e]++;
    entry_owner[t][e] = pair;
    pair_axi[t][p.src][p.lid]++;
    pair_entry[t][p.src][p.lid] = e;
    begin
      int used = 0;
      for (int k = 0; k < Share; k++) if (entry_units[t][k] > 0) used++;
      if (used > table_peak[t]) table_peak[t] = used;
    end
  endfunction

  function automatic void unit_axi_done(tgt_unit u);
    u.ready_cycle = now;
    if (u.entry >= 0) begin
      entry_axi[u.table_index][u.entry]--;
      pair_axi[u.table_index][u.src][u.lid]--;
    end
    answers[resp_key(u.src, u.write, u.tag)] = u;
  endfunction

  function automatic void unit_finished(tgt_unit u);
    int t = u.table_index;
    answers.delete(resp_key(u.src, u.write, u.tag));
    if (u.write) open_writes.delete(resp_key(u.src, u.write, u.tag));
    if (u.entry >= 0) begin
      entry_units[t][u.entry]--;
      if (entry_units[t][u.entry] == 0) entry_free_at[t][u.entry] = now + FreeMargin;
    end
    if (u.dropped) begin
      loose_units--;
      loose_until = now + FreeMargin;
    end
    pair_units[u.src][u.write][u.lid]--;
    if (u.write) wr_tags[u.src].push_back(u.tag);
    else rd_tags[u.src].push_back(u.tag);
    units_open--;
    units_done++;
    foreach (reads_held[i])
      if (reads_held[i] == u) begin
        reads_held.delete(i);
        break;
      end
  endfunction

  // ------------------------------------------------------------------
  // AXI master side

  // The target presents every piece in the port's beats, also at a port
  // narrower than the network beat
  function automatic void check_ax(tgt_piece p, ax_t ax, string channel);
    bit port_form = ax.len === p.axlen && ax.size === p.axsize;
    bit beat_form = !p.fixed && (1 << p.size) > TgtBytes && ax.len === 8'(p.beats - 1) &&
                    ax.size === 3'(p.size);
    if (beat_form) beat_form_seen++;
    if (ax.addr !== p.addr || !port_form ||
        ax.burst !== p.axburst || ax.lock !== 1'b0 || ax.cache !== p.cache ||
        ax.prot !== p.prot || ax.qos !== p.qos)
      fail($sformatf({"%s of piece %0d: seen addr %h len %0d size %0d burst %0d lock %0d cache %h ",
                      "prot %h qos %h, expected addr %h len %0d size %0d burst %0d lock 0 cache %h ",
                      "prot %h qos %h"}, channel, p.serial, ax.addr, ax.len, ax.size, ax.burst,
                     ax.lock, ax.cache, ax.prot, ax.qos, p.addr, p.axlen, p.axsize, p.axburst,
                     p.cache, p.prot, p.qos));
  endfunction

  function automatic tgt_piece oldest(ref tgt_piece q[$], input int id, input string channel);
    bit crit = id >= Share;
    if (q.size() == 0)
      fail($sformatf("%s with ID %0d but no %s request of that class is waiting", channel, id,
                     crit ? "critical" : "bulk"));
    return q.pop_front();
  endfunction

  function automatic void show_reads_held();
    foreach (reads_held[i]) begin
      tgt_piece held = reads_held[i].first_piece();
      $display("read piece %0d crit %0d: %0d beats, %0d received, %0d sent, head %0d", held.serial,
               held.crit, held.beats, held.r_taken, reads_held[i].data_sent,
               reads_held[i].head_shown);
    end
  endfunction

  // Presentation, stability and handshake of AR or AW
  function automatic void address_channel(bit valid, bit ready, ax_t ax, string channel,
                                          ref bit shown, ref ax_t snap, output bit first,
                                          output bit taken);
    first = 0;
    taken = 0;
    if (!valid) begin
      if (shown) fail($sformatf("%sVALID dropped before its handshake", channel));
      return;
    end
    if (!shown) begin
      shown = 1;
      snap = ax;
      first = 1;
    end else if (ax !== snap) begin
      fail($sformatf("%s changed before its handshake", channel));
    end
    if (ready) begin
      shown = 0;
      taken = 1;
    end
  endfunction

  function automatic void watch_ar();
    int id = int'(axi_req.ar.id);
    bit first;
    bit taken;
    address_channel(axi_req.ar_valid, axi_rsp.ar_ready, axi_req.ar, "AR", ar_shown, ar_snap, first,
                    taken);
    if (first) begin
      int bulk_taken = 0;
      int all_taken = 0;
      int bulk_held = 0;
      ar_piece = oldest(waiting_reads[id >= Share], id, "AR");
      ar_piece.shown_cycle = now;
      check_ax(ar_piece, axi_req.ar, "AR");
      if (now < ar_piece.head_cycle + 1)
        fail($sformatf("AR of piece %0d presented %0d cycles after its head crossed the link",
                       ar_piece.serial, now - ar_piece.head_cycle));
      claim_id(ar_piece, id);
      foreach (reads_held[i]) begin
        tgt_piece held = reads_held[i].first_piece();
        int left = held.beats - reads_held[i].data_sent;
        int sure = left - PrefetchMargin;
        if (sure < 0) sure = 0;
        all_taken += sure;
        if (!held.crit) begin
          bulk_taken += sure;
          bulk_held += left;
        end
      end
      if (!ar_piece.crit && bulk_taken + ar_piece.beats > RespSlots - CritSlots) begin
        show_reads_held();
        fail($sformatf("bulk AR of %0d beats presented with at least %0d bulk staging slots taken",
                       ar_piece.beats, bulk_taken));
      end
      if (all_taken + ar_piece.beats > RespSlots) begin
        show_reads_held();
        fail($sformatf("AR of %0d beats presented with at least %0d staging slots taken",
                       ar_piece.beats, all_taken));
      end
      if (!ar_piece.crit && bulk_held + ar_piece.beats > bulk_beats_peak)
        bulk_beats_peak = bulk_held + ar_piece.beats;
      reads_held.push_back(ar_piece.unit);
      pieces_seen[0][ar_piece.crit]++;
    end
    if (taken) begin
      ar_piece.addr_done = 1;
      ar_piece.answer_at = now + pick_latency();
      sub_reads[id].push_back(ar_piece);
      ar_log.push_back(ar_piece);
      last_progress = now;
    end
  endfunction

  // The oldest write of the class that a port reset did not catch. Only the
  // one that was waiting behind the presented AW may still come during it.
  function automatic tgt_piece next_aw(int id);
    bit crit = id >= Share;
    bit window = er_first >= 0 && now >= er_first + 2 && (er_last < 0 || now <= er_last + 2);
    tgt_piece p;
    if (waiting_writes[crit].size() == 0) return oldest(waiting_writes[crit], id, "AW");
    if (window) begin
      if (!hidden_allowed)
        fail($sformatf("AW with ID %0d presented while the port was in reset", id));
      hidden_allowed = 0;
      return waiting_writes[crit].pop_front();
    end
    for (int i = 0; i < waiting_writes[crit].size(); i++) begin
      p = waiting_writes[crit][i];
      if (p.doomed_at == 0) begin
        waiting_writes[crit].delete(i);
        return p;
      end
    end
    fail($sformatf("AW with ID %0d presented, every waiting write of its class was queued in a port reset", id));
    return null;
  endfunction

  function automatic void watch_aw();
    int id = int'(axi_req.aw.id);
    bit first;
    bit taken;
    address_channel(axi_req.aw_valid, axi_rsp.aw_ready, axi_req.aw, "AW", aw_shown, aw_snap, first,
                    taken);
    if (first) begin
      int open_bulk = 0;
      aw_piece = next_aw(id);
      aw_piece.shown_cycle = now;
      check_ax(aw_piece, axi_req.aw, "AW");
      if (aw_piece.tail_cycle == 0 || now < aw_piece.tail_cycle + 2)
        fail($sformatf("AW of piece %0d presented before the whole packet was staged", aw_piece.serial));
      foreach (w_order[i]) if (!w_order[i].crit) open_bulk++;
      if (!aw_piece.crit && w_order.size() > 0)
        fail($sformatf("bulk AW of piece %0d presented while %0d earlier W bursts are unfinished",
                       aw_piece.serial, w_order.size()));
      if (aw_piece.crit && open_bulk > 1)
        fail($sformatf("critical AW of piece %0d presented while %0d bulk W bursts are unfinished",
                       aw_piece.serial, open_bulk));

      // A BRESP of the class taken on this edge counts as received
      begin
        int busy = writes_out[aw_piece.crit];
        if (b_busy && !b_bogus && axi_rsp.b_valid && axi_req.b_ready &&
            b_piece.crit == aw_piece.crit)
          busy--;
        if (busy >= WriteTrackers)
          fail($sformatf("AW of piece %0d presented with %0d %s write pieces awaiting BRESP",
                         aw_piece.serial, busy, aw_piece.crit ? "critical" : "bulk"));
      end
      claim_id(aw_piece, id);
      w_order.push_back(aw_piece);
      pieces_seen[1][aw_piece.crit]++;
    end
    if (taken) begin
      aw_piece.addr_done = 1;
      writes_out[aw_piece.crit]++;
      if (writes_out[aw_piece.crit] > writes_out_peak[aw_piece.crit])
        writes_out_peak[aw_piece.crit] = writes_out[aw_piece.crit];
      sub_writes[id].push_back(aw_piece);
      aw_log.push_back(aw_piece);
      if (aw_piece.w_done) aw_piece.answer_at = now + pick_latency();
      last_progress = now;
    end
  endfunction

  function automatic void watch_w();
    tgt_piece p;
    int j;
    addr_t lo, hi;
    if (!axi_req.w_valid) begin
      if (w_shown) fail("WVALID dropped before its handshake");
      if (w_more) fail("W burst bubbles between two beats");
      return;
    end
    if (w_order.size() == 0) fail("W beat presented with no AW presented for it");
    p = w_order[0];
    j = p.w_taken;
    if (!w_shown) begin
      w_shown = 1;
      w_snap_data = axi_req.w.data;
      w_snap_strb = axi_req.w.strb;
      w_snap_last = axi_req.w.last;
    end else if (axi_req.w.data !== w_snap_data || axi_req.w.strb !== w_snap_strb ||
                 axi_req.w.last !== w_snap_last) begin
      fail("W beat changed before its handshake");
    end
    if (!axi_rsp.w_ready) begin
      w_more = 0;
      return;
    end
    w_shown = 0;
    if (axi_req.w.strb !== p.wstrb[j])
      fail($sformatf("W beat %0d of piece %0d: strobes %h, expected %h", j, p.serial,
                     axi_req.w.strb, p.wstrb[j]));
    for (int b = 0; b < FlitBytes; b++)
      if (p.wstrb[j][b] && axi_req.w.data[8*b+:8] !== p.wdata[j][8*b+:8])
        fail($sformatf("W beat %0d of piece %0d: byte lane %0d is %h, expected %h", j, p.serial, b,
                       axi_req.w.data[8*b+:8], p.wdata[j][8*b+:8]));
    if (axi_req.w.last !== (j == p.beats - 1))
      fail($sformatf("W beat %0d of %0d of piece %0d has WLAST %0d", j, p.beats, p.serial,
                     axi_req.w.last));
    beat_range(p, j, lo, hi);
    for (addr_t x = lo; x < hi; x++)
      if (p.wstrb[j][x%FlitBytes]) mem[x] = axi_req.w.data[8*(x%FlitBytes)+:8];
    p.w_taken++;
    last_progress = now;
    w_more = !axi_req.w.last;
    if (axi_req.w.last) begin
      void'(w_order.pop_front());
      p.w_done = 1;
      w_log.push_back(p);
      foreach (writes_held[i])
        if (writes_held[i] == p) begin
          writes_held.delete(i);
          break;
        end
      if (p.addr_done) p.answer_at = now + pick_latency();
    end
  endfunction

  function automatic void note_error(tgt_piece p, logic [1:0] resp);
    int kind;
    tgt_err_owed owed = null;
    if (resp == Okay) return;
    kind = resp == SlvErr ? int'(ErrSlverr) : resp == DecErr ? int'(ErrDecerr) : int'(ErrExokay);
    foreach (errs_owed[i])
      if (errs_owed[i].piece == p) owed = errs_owed[i];
    if (owed == null) begin
      owed = new;
      owed.piece = p;
      owed.write = p.write;
      owed.crit = p.crit;
      owed.addr = p.addr;
      owed.cycle = now;
      errs_owed.push_back(owed);
    end
    owed.kinds |= 1 << kind;
  endfunction

  function automatic void owe_unknown(bit write);
    tgt_err_owed owed = new;
    owed.piece = null;
    owed.write = write;
    owed.crit = 0;
    owed.addr = '0;
    owed.kinds = 1 << int'(ErrUnknownId);
    owed.cycle = now;
    errs_owed.push_back(owed);
    unknown_ids++;
  endfunction

  // R handshake cycles and reads between AR and RLAST, for the read rate test
  longint r_beat_cycles[$];
  bit rate_probe_on;
  int reads_at_port;
  longint reads_at_port_sum;
  longint rate_cycles;

  // What held the next bulk read and the bulk response stream in each cycle of the read rate test
  typedef struct packed {
    logic read_front;
    logic table_wait;
    logic room_wait;
    logic ar_wait;
    logic read_go;
    logic flit_sent;
    logic head_wait;
    logic none_done;
    logic done_wait;
    logic [8:0] room;
  } rate_probe_t;

  rate_probe_t rate_probes[$];
  longint rate_probe_cycles[$];

  function automatic void probe_read_path();
    rate_probe_t probe;
    probe.read_front = dut.u_req.is_read[0];
    probe.table_wait = dut.u_req.is_read[0] && !dut.u_req.rd_lookup_ok[0];
    probe.room_wait = dut.u_req.is_read[0] && dut.u_req.rd_lookup_ok[0] && !dut.u_req.read_fits[0];
    probe.ar_wait = dut.u_req.is_read[0] && dut.u_req.rd_lookup_ok[0] && dut.u_req.read_fits[0]
                    && !dut.u_req.bulk_read_go;
    probe.read_go = dut.u_req.bulk_read_go;
    probe.flit_sent = inj_valid[1] && inj_ready[1];
    probe.head_wait = !inj_valid[1] && dut.u_rsp.u_inject.g_stream[0].u_stream.head_valid_q;
    probe.none_done = !inj_valid[1] && !dut.u_rsp.u_inject.g_stream[0].u_stream.head_valid_q
                      && !dut.u_rsp.rd_done_valid[0];
    probe.done_wait = !inj_valid[1] && !dut.u_rsp.u_inject.g_stream[0].u_stream.head_valid_q
                      && dut.u_rsp.rd_done_valid[0];
    probe.room = 9'(dut.u_rsp.rd_room[0]);
    rate_probes.push_back(probe);
    rate_probe_cycles.push_back(now);
  endfunction

  function automatic void report_read_path(longint first, longint last);
    longint count[9];
    longint cycles;
    longint room_sum;
    cycles = 0;
    room_sum = 0;
    foreach (count[i]) count[i] = 0;
    foreach (rate_probes[i]) begin
      if (rate_probe_cycles[i] < first || rate_probe_cycles[i] > last) continue;
      cycles++;
      count[0] += rate_probes[i].read_front;
      count[1] += rate_probes[i].table_wait;
      count[2] += rate_probes[i].room_wait;
      count[3] += rate_probes[i].ar_wait;
      count[4] += rate_probes[i].read_go;
      count[5] += rate_probes[i].flit_sent;
      count[6] += rate_probes[i].head_wait;
      count[7] += rate_probes[i].none_done;
      count[8] += rate_probes[i].done_wait;
      room_sum += rate_probes[i].room;
    end
    $display("read path: %0d cycles, bulk read at the front %0d, waiting for a table entry %0d, for staging room %0d, for the AR register %0d, ARs %0d, mean bulk room %.1f",
             cycles, count[0], count[1], count[2], count[3], count[4], real'(room_sum) / cycles);
    $display("read path: bulk stream sent %0d flits, idle with its head loaded %0d, with no finished response %0d, with one waiting for the head builder %0d",
             count[5], count[6], count[7], count[8]);
    if (count[6] != 0) fail("read rate: the bulk response stream idled with its next head loaded");
  endfunction

  function automatic void watch_r();
    tgt_piece p;
    if (!axi_req.r_ready && live_cycles > 1) fail("RREADY low out of reset");
    if (axi_req.ar_valid && axi_rsp.ar_ready) reads_at_port++;
    if (r_beat_cycles.size() != 0) begin
      rate_cycles++;
      reads_at_port_sum += reads_at_port;
    end
    if (!(axi_rsp.r_valid && axi_req.r_ready)) return;
    r_beat_cycles.push_back(now);
    if (axi_rsp.r.last && !r_bogus) reads_at_port--;
    r_busy = 0;
    last_progress = now;
    if (r_bogus) begin
      owe_unknown(0);
      return;
    end
    p = r_piece;
    p.rdata.push_back(axi_rsp.r.data);
    p.rresp.push_back(axi_rsp.r.resp);
    p.unit.merged = worse(p.unit.merged, axi_rsp.r.resp);
    if (axi_rsp.r.resp == ExOkay) p.unit.exokay = 1;
    if (r_made_now) made_answers++;
    else note_error(p, axi_rsp.r.resp);
    p.r_taken++;
    if (axi_rsp.r.last) begin
      void'(sub_reads[int'(axi_rsp.r.id)].pop_front());
      unit_axi_done(p.unit);
    end
  endfunction

  function automatic void watch_b();
    tgt_piece p;
    tgt_unit u;
    if (!axi_req.b_ready && live_cycles > 1) fail("BREADY low out of reset");
    if (!(axi_rsp.b_valid && axi_req.b_ready)) return;
    b_busy = 0;
    last_progress = now;
    if (b_bogus) begin
      owe_unknown(1);
      return;
    end
    p = b_piece;
    u = p.unit;
    p.b_cycle = now;
    writes_out[p.crit]--;
    void'(sub_writes[int'(axi_rsp.b.id)].pop_front());
    u.merged = worse(u.merged, axi_rsp.b.resp);
    if (b_made_now) made_answers++;
    else note_error(p, axi_rsp.b.resp);
    u.answered++;
    if (u.answered == u.pieces) unit_axi_done(u);
  endfunction

  function automatic int bogus_id();
    return 2 * Share + $urandom_range(255 - 2 * Share);
  endfunction

  function automatic void drive_r();
    int ids[$];
    int id;
    tgt_piece p;
    addr_t lo, hi;
    data_t d;
    logic [1:0] resp;
    if (r_busy) return;
    r_made_now = 0;
    r_made <= 1'b0;
    if (answering) begin
      foreach (sub_reads[k]) if (sub_reads[k].size() > 0) ids.push_back(k);
      if (ids.size() == 0) begin
        axi_rsp.r_valid <= 1'b0;
        return;
      end
      id = ids[0];
      p = sub_reads[id][0];
      r_busy = 1;
      r_bogus = 0;
      r_piece = p;
      r_made_now = 1;
      r_made <= 1'b1;
      axi_rsp.r_valid <= 1'b1;
      axi_rsp.r <= '{id: 8'(id), data: '0, resp: SlvErr, last: p.r_taken == p.beats - 1};
      return;
    end
    if (unknown_per_mille > 0 && $urandom_range(999) < unknown_per_mille) begin
      r_busy = 1;
      r_bogus = 1;
      axi_rsp.r_valid <= 1'b1;
      axi_rsp.r <= '{id: 8'(bogus_id()), data: random_data(), resp: 2'($urandom), last: 1'b1};
      return;
    end
    foreach (sub_reads[k])
      if (sub_reads[k].size() > 0 && sub_reads[k][0].answer_at <= now && !hold_r.exists(k)) ids.push_back(k);
    if (ids.size() == 0 || !chance(r_valid_percent)) begin
      axi_rsp.r_valid <= 1'b0;
      return;
    end
    id = ids[$urandom_range(ids.size() - 1)];
    foreach (ids[i]) if (ids[i] == r_last_id && chance(stick_percent)) id = r_last_id;
    if (r_last_id >= 0 && id != r_last_id && sub_reads.exists(r_last_id) &&
        sub_reads[r_last_id].size() > 0 && sub_reads[r_last_id][0].r_taken > 0)
      r_interleaved++;
    r_last_id = id;
    p = sub_reads[id][0];
    beat_range(p, p.r_taken, lo, hi);
    d = random_data();
    for (addr_t x = lo; x < hi; x++) d[8*(x%FlitBytes)+:8] = mem_read(x);
    resp = resp_at(lo);
    r_busy = 1;
    r_bogus = 0;
    r_piece = p;
    axi_rsp.r_valid <= 1'b1;
    axi_rsp.r <= '{id: 8'(id), data: d, resp: resp, last: p.r_taken == p.beats - 1};
  endfunction

  function automatic void drive_b();
    int ids[$];
    int id;
    tgt_piece p;
    if (b_busy) return;
    b_made_now = 0;
    b_made <= 1'b0;
    if (answering) begin
      foreach (sub_writes[k]) if (sub_writes[k].size() > 0 && sub_writes[k][0].w_done) ids.push_back(k);
      if (ids.size() == 0) begin
        axi_rsp.b_valid <= 1'b0;
        return;
      end
      id = ids[0];
      p = sub_writes[id][0];
      b_busy = 1;
      b_bogus = 0;
      b_piece = p;
      b_made_now = 1;
      b_made <= 1'b1;
      axi_rsp.b_valid <= 1'b1;
      axi_rsp.b <= '{id: 8'(id), resp: SlvErr};
      return;
    end
    if (unknown_per_mille > 0 && $urandom_range(999) < unknown_per_mille) begin
      b_busy = 1;
      b_bogus = 1;
      axi_rsp.b_valid <= 1'b1;
      axi_rsp.b <= '{id: 8'(bogus_id()), resp: 2'($urandom)};
      return;
    end
    foreach (sub_writes[k])
      if (sub_writes[k].size() > 0 && sub_writes[k][0].w_done && sub_writes[k][0].answer_at <= now &&
          (!hold_b.exists(k) || b_let.exists(k) && b_let[k] > 0))
        ids.push_back(k);
    if (ids.size() == 0 || !chance(b_valid_percent)) begin
      axi_rsp.b_valid <= 1'b0;
      return;
    end
    id = ids[$urandom_range(ids.size() - 1)];
    if (hold_b.exists(id)) b_let[id]--;
    p = sub_writes[id][0];
    b_busy = 1;
    b_bogus = 0;
    b_piece = p;
    axi_rsp.b_valid <= 1'b1;
    axi_rsp.b <= '{id: 8'(id), resp: resp_at(p.addr)};
  endfunction

  function automatic bit owed_at_port();
    foreach (sub_reads[k]) if (sub_reads[k].size() > 0) return 1;
    foreach (sub_writes[k]) if (sub_writes[k].size() > 0) return 1;
    return ar_shown || aw_shown || w_order.size() > 0;
  endfunction

  function automatic void drive_subordinate();
    if (port_down) answering = 1;
    else if (answering && !owed_at_port() && !r_busy && !b_busy) answering = 0;
    ep_in_reset <= answering;
    if (answering) begin
      if (er_first < 0 || er_last >= 0) begin
        er_first = now;
        er_last = -1;
        hidden_allowed = 1;
      end
    end else if (er_first >= 0 && er_last < 0) begin
      er_last = now - 1;
    end
    axi_rsp.ar_ready <= answering || chance(ar_ready_percent);
    axi_rsp.aw_ready <= answering ||
        (chance(aw_ready_percent) && (!aw_after_wlast || (aw_shown && aw_piece.w_done)));
    axi_rsp.w_ready <= answering || chance(w_ready_percent);
    ar_room <= chance(room_percent);
    aw_room <= chance(room_percent);
    drive_r();
    drive_b();
  endfunction

  // A write still queued in the target when the port goes into reset, or
  // queued while it is in reset, is answered with SLVERR and never presented.
  // ep_in_reset driven at edge c is seen in cycle c, a head taken in cycle c
  // is credited at edge c + 2, and an AW loaded in cycle c is first seen at
  // edge c + 2. A write already waiting behind the presented AW in the
  // two-entry AW buffer was handed over before the reset and is presented, so
  // one write of the window may still be shown. The others are taken as
  // dropped once their response arrives.
  function automatic void mark_doomed();
    if (er_first < 0) return;
    if (now < er_first + 2) return;
    if (er_last >= 0 && now > er_last + 2) return;
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < waiting_writes[c].size(); i++) begin
        tgt_piece p = waiting_writes[c][i];
        if (p.flits_out > 0 && p.shown_cycle == 0 && p.doomed_at == 0) begin
          p.doomed_at = now;
          // Its slots may be freed from now on
          foreach (writes_held[k])
            if (writes_held[k] == p) begin
              writes_held.delete(k);
              break;
            end
          if (p.unit.entry < 0 && !p.unit.dropped) begin
            p.unit.dropped = 1;
            loose_units++;
          end
        end
      end
  endfunction

  // A response for a write with pieces never presented: every one of those
  // must have been queued during a port reset
  function automatic tgt_unit take_dropped(int key);
    tgt_unit u;
    longint due = 0;
    if (!open_writes.exists(key)) return null;
    u = open_writes[key];
    foreach (u.members[i]) begin
      tgt_piece p = u.members[i];
      if (p.shown_cycle != 0 || p.dropped) continue;
      if (p.doomed_at == 0) return null;
    end
    foreach (u.members[i]) begin
      tgt_piece p = u.members[i];
      if (p.shown_cycle != 0 || p.dropped) continue;
      p.dropped = 1;
      dropped_writes++;
      if (p.doomed_at - 2 > due) due = p.doomed_at - 2;
      u.merged = worse(u.merged, SlvErr);
      u.answered++;
      for (int k = 0; k < waiting_writes[p.crit].size(); k++)
        if (waiting_writes[p.crit][k] == p) begin
          waiting_writes[p.crit].delete(k);
          break;
        end
      foreach (writes_held[k])
        if (writes_held[k] == p) begin
          writes_held.delete(k);
          break;
        end
    end
    if (u.answered != u.pieces) return null;
    unit_axi_done(u);
    u.ready_cycle = due;
    return u;
  endfunction

  // ------------------------------------------------------------------
  // Router local input: the target's response streams

  function automatic void check_response_head(int c, gx_head_t h, tgt_unit u);
    tgt_piece p = u.first_piece();
    int src = u.src;
    logic [1:0] resp = h.resp;
    longint age;
    if (h.msg !== (u.write ? MsgWriteResp : MsgReadResp) || h.crit !== u.crit ||
        h.local_id !== LocalIdWidth'(u.lid) || h.tag !== TagWidth'(u.tag))
      fail($sformatf("response head msg %0d crit %0d lid %0d tag %0d, expected msg %0d crit %0d lid %0d tag %0d",
                     h.msg, h.crit, h.local_id, h.tag, u.write ? 3 : 2, u.crit, u.lid, u.tag));
    if (c != (u.crit ? 0 : 1)) fail("response on the stream of the other class");
    if (h.src_x !== CoordWidth'(TgtX) || h.src_y !== CoordWidth'(TgtY) ||
        h.dst_x !== CoordWidth'(node_x(src)) || h.dst_y !== CoordWidth'(node_y(src)))
      fail($sformatf("response head coordinates src (%0d,%0d) dst (%0d,%0d), expected dst node %0d",
                     h.src_x, h.src_y, h.dst_x, h.dst_y, src));
    if (h.port !== gx_xy_route(CoordWidth'(TgtX), CoordWidth'(TgtY), CoordWidth'(node_x(src)),
                               CoordWidth'(node_y(src))))
      fail($sformatf("response head port %0d, route says %0d", h.port,
                     gx_xy_route(CoordWidth'(TgtX), CoordWidth'(TgtY), CoordWidth'(node_x(src)),
                                 CoordWidth'(node_y(src)))));
    if (u.write) begin
      if (h.beats_m1 !== 4'd0 || h.split_first !== 1'b1 || h.split_last !== 1'b1)
        fail($sformatf("write response beats_m1 %0d split %0d%0d, expected 0 and both flags",
                       h.beats_m1, h.split_first, h.split_last));
    end else begin
      if (h.beats_m1 !== 4'(p.beats - 1) || h.split_first !== p.first || h.split_last !== p.last)
        fail($sformatf("read response beats_m1 %0d split %0d%0d, expected %0d and %0d%0d",
                       h.beats_m1, h.split_first, h.split_last, p.beats - 1, p.first, p.last));
    end
    if (!(resp === u.merged || u.merged == Okay && resp === ExOkay && u.exokay && !u.write))
      fail($sformatf("%s response resp %0d, the most severe from the subordinate is %0d",
                     u.write ? "write" : "read", resp, u.merged));
    age = 16'(16'(inj_shown_at[c]) - h.timestamp);
    if (age > inj_shown_at[c] - u.ready_cycle)
      fail($sformatf("response timestamp %0d outside cycles %0d to %0d", h.timestamp,
                     u.ready_cycle, inj_shown_at[c]));
  endfunction

  function automatic void check_response_data(tgt_unit u, int j, payload_t flit);
    tgt_piece p = u.first_piece();
    addr_t lo, hi;
    logic [1:0] rr = flit[FlitBits+:2];
    beat_range(p, j, lo, hi);
    for (addr_t x = lo; x < hi; x++)
      if (flit[8*(x%FlitBytes)+:8] !== p.rdata[j][8*(x%FlitBytes)+:8])
        fail($sformatf("read response of piece %0d beat %0d: byte %h is %h, expected %h", p.serial,
                       j, x, flit[8*(x%FlitBytes)+:8], p.rdata[j][8*(x%FlitBytes)+:8]));
    if (!(rr === p.rresp[j] || p.rresp[j] == ExOkay && rr === Okay))
      fail($sformatf("read response of piece %0d beat %0d: RRESP %0d, expected %0d", p.serial, j,
                     rr, p.rresp[j]));
  endfunction

  function automatic void watch_inj(int c);
    gx_flit_ctl_t ctl = inj_ctl[c];
    payload_t flit = inj_payload[c];
    tgt_unit u;
    if (ctl.valid !== inj_valid[c]) fail($sformatf("stream %0d: ctl.valid differs from inj_valid", c));
    if (!inj_valid[c]) begin
      if (inj_shown[c]) fail($sformatf("stream %0d: flit withdrawn before inj_ready", c));
      if (inj_more[c]) fail($sformatf("stream %0d: bubble inside a packet", c));
      return;
    end
    if (ctl.vc !== gx_vc_t'(c == 0 ? VcRespCrit : VcRespBulk))
      fail($sformatf("stream %0d presents a flit on VC %0d", c, ctl.vc));
    if (!inj_shown[c]) begin
      inj_shown[c] = 1;
      inj_snap[c] = flit;
      inj_ctl_snap[c] = ctl;
      inj_shown_at[c] = now;
      if (inj_unit[c] == null) begin
        gx_head_t h = flit[HeadWidth-1:0];
        int src = int'(h.dst_y) * MeshX + int'(h.dst_x);
        int key = src * 256 + int'(h.msg) * 64 + int'(h.tag);
        if (!ctl.head) fail($sformatf("stream %0d: packet starts without a head", c));
        if (!answers.exists(key) && take_dropped(key) == null)
          fail($sformatf("stream %0d: response head (dst node %0d msg %0d tag %0d) with nothing answered for it",
                         c, src, h.msg, h.tag));
        u = answers[key];
        if (u.head_shown) fail($sformatf("stream %0d: second response for one request", c));
        if (now <= u.ready_cycle) fail("response head presented before its last AXI response");
        u.head_shown = 1;
        inj_unit[c] = u;
        inj_flit[c] = 0;
        check_response_head(c, h, u);
      end
    end else if (flit !== inj_snap[c] || ctl !== inj_ctl_snap[c]) begin
      fail($sformatf("stream %0d: flit changed before inj_ready", c));
    end
    if (!inj_ready[c]) begin
      inj_more[c] = 0;
      return;
    end
    inj_shown[c] = 0;
    last_progress = now;
    u = inj_unit[c];
    if (inj_flit[c] > 0) begin
      if (ctl.head) fail($sformatf("stream %0d: head flag inside a packet", c));
      check_response_data(u, inj_flit[c] - 1, flit);
      u.data_sent++;
    end
    if (ctl.tail !== (inj_flit[c] == (u.write ? 0 : u.first_piece().beats)))
      fail($sformatf("stream %0d: tail flag %0d on flit %0d", c, ctl.tail, inj_flit[c]));
    inj_flit[c]++;
    inj_more[c] = !ctl.tail;
    if (ctl.tail) begin
      inj_unit[c] = null;
      unit_finished(u);
    end
  endfunction

  // ------------------------------------------------------------------
  // Error events

  function automatic void match_err(gx_err_t e);
    tgt_err_owed hit = null;
    int kind;
    kind = int'(e.kind);
    err_events++;
    if (e.node !== NodeWidth'(TgtNode))
      fail($sformatf("error event from node %0d, the target is node %0d", e.node, TgtNode));
    foreach (errs_owed[i]) begin
      tgt_err_owed o = errs_owed[i];
      if ((o.kinds >> kind) & 1 && !((o.seen >> kind) & 1) && o.write == e.write &&
          (kind == int'(ErrUnknownId) || o.crit == e.crit && o.addr == e.addr)) begin
        hit = o;
        break;
      end
    end
    if (hit == null)
      fail($sformatf("error event kind %0d write %0d crit %0d addr %h matches no failed response",
                     kind, e.write, e.crit, e.addr));
    if (kind == int'(ErrUnknownId) && (e.crit !== 1'b0 || e.addr !== '0))
      fail("unknown-ID event with a class or an address");
    hit.seen |= 1 << kind;
  endfunction

  // Built responses on err, and dropped R (bit 0) and B (bit 1) on err_unknown,
  // all three possibly in one cycle
  function automatic void watch_err();
    gx_err_t dropped;
    if (err.valid && err.kind == ErrUnknownId) fail("unknown-ID event among the built responses");
    if (err.valid) match_err(err);
    for (int b = 0; b < 2; b++) begin
      if (err_unknown[b] !== 1'b1) continue;
      dropped = '0;
      dropped.valid = 1'b1;
      dropped.kind = ErrUnknownId;
      dropped.node = NodeWidth'(TgtNode);
      dropped.write = b[0];
      match_err(dropped);
    end
  endfunction

  function automatic void check_errors_owed();
    foreach (errs_owed[i])
      if (errs_owed[i].seen == 0)
        fail($sformatf("no error event for a %s response (kinds %b, addr %h) of cycle %0d",
                       errs_owed[i].write ? "write" : "read", errs_owed[i].kinds, errs_owed[i].addr,
                       errs_owed[i].cycle));
  endfunction

  // ------------------------------------------------------------------
  // Write staging: flits that surely sit in the staging RAM

  function automatic void check_write_staging();
    int staged[2] = '{0, 0};
    foreach (writes_held[i]) begin
      tgt_piece p = writes_held[i];
      int data_in = p.flits_out - 1;
      int sure = data_in - p.w_taken - PrefetchMargin;
      if (sure < 0) sure = 0;
      if (p.shown_cycle == 0 && !p.crit) sure++;
      staged[p.crit] += sure;
    end
    if (staged[0] > WrBulkSlots)
      fail($sformatf("at least %0d bulk write flits staged, the bulk share is %0d", staged[0],
                     WrBulkSlots));
    if (staged[1] > WrCritSlots)
      fail($sformatf("at least %0d critical write beats staged, the critical share is %0d", staged[1],
                     WrCritSlots));
    if (staged[0] + staged[1] > WrBulkSlots + WrCritSlots)
      fail($sformatf("at least %0d write flits staged, the staging RAM holds %0d",
                     staged[0] + staged[1], WrBulkSlots + WrCritSlots));
    for (int c = 0; c < 2; c++) if (staged[c] > wr_staged_peak[c]) wr_staged_peak[c] = staged[c];
  endfunction

  // ------------------------------------------------------------------
  // Clock and reset

  // Checked from the second cycle of a reset, after one clock edge in it
  function automatic void check_reset_outputs();
    reset_cycles++;
    if (reset_cycles < 2) return;
    if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || inj_valid != 2'b00 ||
        inj_ctl[0].valid || inj_ctl[1].valid || ej_credit != '0 || err.valid || err_unknown != '0)
      fail($sformatf("an output is active during reset: AR %0d AW %0d W %0d inj %b credit %b err %0d %b",
                     axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid, inj_valid, ej_credit,
                     err.valid, err_unknown));
  endfunction

  function automatic void drive_idle();
    ej_ctl <= '0;
    ej_payload <= '0;
    axi_rsp <= '0;
    inj_allow <= '0;
    timestamp <= '0;
  endfunction

  always @(posedge clk) begin
    now++;
    if (now > cycle_limit) fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
    if (now - last_progress > StallLimit && (units_open > 0 || bursts_left > 0))
      fail($sformatf("no progress for %0d cycles with %0d responses owed", StallLimit, units_open));
    if (!rst_n) begin
      check_reset_outputs();
      drive_idle();
      live_cycles = 0;
    end else begin
      reset_cycles = 0;
      live_cycles++;
      take_credits();
      mark_doomed();
      watch_ar();
      watch_aw();
      watch_w();
      watch_r();
      if (rate_probe_on) probe_read_path();
      watch_b();
      watch_inj(0);
      watch_inj(1);
      watch_err();
      check_write_staging();
      drive_network();
      drive_subordinate();
      for (int c = 0; c < 2; c++) inj_allow[c] <= chance(inj_ready_percent[c]);
      inj_prefer <= chance(50);
      timestamp <= 16'(now + 1);
    end
  end

  task automatic reset_dut(int cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    reset_cycles = 0;
    clear_model();
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    last_progress = now;
  endtask

  // ------------------------------------------------------------------
  // Test helpers

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit idle();
    return bursts_left == 0 && units_open == 0 && streams_empty() && vc_queue[0].size() == 0 &&
           vc_queue[1].size() == 0 && net_packet[0] == null && net_packet[1] == null;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge clk);
  endtask

  task automatic run_random(int bursts);
    bursts_left = bursts;
    wait_idle();
  endtask

  // A single burst for the directed tests
  task automatic burst(int src, int lid, bit write, bit crit, addr_t a, int s, int len,
                       logic [1:0] kind, ref tgt_piece pieces[$]);
    pieces.delete();
    make_burst(src, lid, write, crit, a, s, len, kind, pieces);
  endtask

  function automatic addr_t page_addr(int page, int offset);
    return addr_t'(((PageBase + page) << 12) + offset);
  endfunction

  // A burst of 16 full network beats in one piece
  task automatic full_piece(int src, int lid, bit write, bit crit, int page, ref tgt_piece pieces[$]);
    burst(src, lid, write, crit, page_addr(page, 0), log2i(FlitBytes), 15, BurstIncr, pieces);
  endtask

  task automatic wait_shown(tgt_piece p, int limit, string what);
    repeat (limit) begin
      if (p.shown_cycle != 0) return;
      @(posedge clk);
    end
    fail($sformatf("%s not presented within %0d cycles (head cycle %0d, tail cycle %0d, flits out %0d)",
                   what, limit, p.head_cycle, p.tail_cycle, p.flits_out));
  endtask

  task automatic wait_answered(tgt_piece p, int limit);
    repeat (limit) begin
      if (p.unit.answered > 0) return;
      @(posedge clk);
    end
    fail($sformatf("piece %0d not answered within %0d cycles", p.serial, limit));
  endtask

  task automatic wait_issued(tgt_piece p, int limit, string what);
    repeat (limit) begin
      if (p.addr_done && p.w_done) return;
      @(posedge clk);
    end
    fail($sformatf("%s: AW or W burst of piece %0d not taken within %0d cycles", what, p.serial,
                   limit));
  endtask

  // Let exactly one held BRESP through on an ID and wait for its handshake
  task automatic answer_one(int id, int limit, output tgt_piece freed);
    if (!sub_writes.exists(id) || sub_writes[id].size() == 0)
      fail($sformatf("no write piece awaiting BRESP on ID %0d", id));
    freed = sub_writes[id][0];
    b_let[id] = 1;
    repeat (limit) begin
      @(posedge clk);
      if (freed.b_cycle != 0) return;
    end
    fail($sformatf("BRESP of piece %0d on ID %0d not given within %0d cycles", freed.serial, id,
                   limit));
  endtask

  function automatic void expect_table_full(int t, string what);
    int used = 0;
    for (int e = 0; e < Share; e++) if (entry_units[t][e] > 0) used++;
    if (used != Share)
      fail($sformatf("%s: table %0d has %0d of %0d entries taken", what, t, used, Share));
  endfunction

  task automatic expect_not_shown(tgt_piece p, int cycles, string what);
    repeat (cycles) begin
      @(posedge clk);
      if (p.shown_cycle != 0) fail($sformatf("%s presented while it must wait", what));
    end
  endtask

  task automatic wait_staged(tgt_piece p, int limit, string what);
    repeat (limit) begin
      if (p.flits_out == (p.write ? p.beats + 1 : 1)) return;
      @(posedge clk);
    end
    fail($sformatf("%s still in the ejection buffer after %0d cycles (%0d flits out)", what, limit,
                   p.flits_out));
  endtask

  function automatic void expect_order(ref tgt_piece log[$], input tgt_piece order[$],
                                    input string what);
    if (log.size() < order.size())
      fail($sformatf("%s: %0d handshakes, expected %0d", what, log.size(), order.size()));
    foreach (order[i])
      if (log[i] != order[i])
        fail($sformatf("%s: position %0d is piece %0d, expected piece %0d", what, i, log[i].serial,
                       order[i].serial));
  endfunction

  // ------------------------------------------------------------------
  // Tests

  task automatic test_zero_load();
    tgt_piece pieces[$];
    gap_percent = 0;
    ar_ready_percent = 100;
    inj_ready_percent = '{100, 100};
    for (int k = 0; k < 8; k++) begin
      burst(k % Nodes, k % Lids, 0, k % 2, page_addr(k, 64 * k), $urandom_range(6), $urandom_range(7),
            BurstIncr, pieces);
      send(pieces);
      wait_idle();
      foreach (pieces[i])
        if (pieces[i].first && pieces[i].shown_cycle - pieces[i].head_cycle != 1)
          fail($sformatf("zero load: ARVALID %0d cycles after the head crossed the link, expected 1",
                         pieces[i].shown_cycle - pieces[i].head_cycle));
      wait_cycles(5);
    end
    gap_percent = 10;
    run_random(40);
  endtask

  // Reads of 16 full beats from every source at a fixed subordinate latency
  // and with nothing held anywhere, so that only the target limits the rate
  task automatic test_read_rate();
    tgt_piece batch[$];
    int latency;
    int per_source;
    int sources;
    int low;
    int high;
    if (!$value$plusargs("latency=%d", latency)) latency = 100;
    if (!$value$plusargs("per_source=%d", per_source)) per_source = 6;
    sources = Nodes;
    gap_percent = 0;
    ar_ready_percent = 100;
    r_valid_percent = 100;
    inj_ready_percent = '{100, 100};
    stick_percent = 100;
    latency_min = latency;
    latency_max = latency;
    r_beat_cycles.delete();
    rate_probe_on = 1;
    reads_at_port = 0;
    reads_at_port_sum = 0;
    rate_cycles = 0;
    for (int k = 0; k < per_source; k++) begin
      for (int s = 0; s < sources; s++) begin
        full_piece(s, 1, 0, 0, k * sources + s, batch);
        send(batch);
      end
    end
    wait_idle();
    if (r_beat_cycles.size() != 16 * per_source * sources)
      fail($sformatf("read rate: %0d R beats, expected %0d", r_beat_cycles.size(),
                     16 * per_source * sources));
    low  = r_beat_cycles.size() / 10;
    high = r_beat_cycles.size() - 1 - r_beat_cycles.size() / 10;
    $display("read rate: %0d sources, subordinate latency %0d cycles, steady state %.3f R beats per port cycle, %.1f reads between AR and RLAST on average",
             sources, latency, real'(high - low) / (r_beat_cycles[high] - r_beat_cycles[low]),
             real'(reads_at_port_sum) / rate_cycles);
    report_read_path(r_beat_cycles[low], r_beat_cycles[high]);

    // The local link's cap at the flit width, less one packet for where the window cuts the stream
    if ((high - low) * 17 < 16 * (r_beat_cycles[high] - r_beat_cycles[low]) - 17 * 16)
      fail("read rate: below the 16/17 R beats per cycle of a flit-width port");
  endtask

  task automatic test_crit_first();
    tgt_piece bulk[$];
    tgt_piece critical[$];
    tgt_piece batch[$];
    tgt_piece order[$];

    // AR: a critical read overtakes the bulk reads waiting behind a presented one
    ar_ready_percent = 0;
    gap_percent = 0;
    ar_log.delete();
    for (int k = 0; k < 4; k++) begin
      burst(k % Nodes, 1 + k / Nodes, 0, 0, page_addr(k, 0), 3, 3, BurstIncr, batch);
      bulk.push_back(batch[0]);
    end
    send(bulk);
    wait_shown(bulk[0], 200, "first bulk AR");
    burst(0, 7, 0, 1, page_addr(9, 0), 3, 1, BurstIncr, critical);
    send(critical);
    wait_cycles(40);
    ar_ready_percent = 100;
    wait_idle();
    order = '{bulk[0], critical[0], bulk[1], bulk[2], bulk[3]};
    expect_order(ar_log, order, "AR order");

    // AW: the same with bulk writes whose data can already flow
    bulk.delete();
    aw_ready_percent = 0;
    w_ready_percent = 100;
    aw_log.delete();
    for (int k = 0; k < 3; k++) begin
      burst(k % Nodes, 2 + k / Nodes, 1, 0, page_addr(16 + k, 0), log2i(FlitBytes), 3, BurstIncr, batch);
      bulk.push_back(batch[0]);
    end
    send(bulk);
    wait_shown(bulk[0], 200, "first bulk AW");
    burst(1, 8, 1, 1, page_addr(24, 0), log2i(FlitBytes), 3, BurstIncr, critical);
    send(critical);
    wait_staged(critical[0], 200, "critical write");
    wait_cycles(40);
    aw_ready_percent = 100;
    wait_idle();
    order = '{bulk[0], critical[0], bulk[1], bulk[2]};
    expect_order(aw_log, order, "AW order");

    // A bulk AW waits for the W burst before it, a critical one may not
    bulk.delete();
    aw_log.delete();
    w_log.delete();
    w_ready_percent = 0;
    for (int k = 0; k < 2; k++) begin
      burst(2 + k, 3, 1, 0, page_addr(32 + k, 0), log2i(FlitBytes), 7, BurstIncr, batch);
      bulk.push_back(batch[0]);
    end
    send(bulk);
    wait_shown(bulk[0], 200, "bulk AW");
    wait_staged(bulk[1], 200, "second bulk write");
    expect_not_shown(bulk[1], 60, "bulk AW behind an unfinished W burst");
    burst(3, 9, 1, 1, page_addr(40, 0), log2i(FlitBytes), 3, BurstIncr, critical);
    send(critical);
    wait_staged(critical[0], 200, "critical write");
    expect_not_shown(bulk[1], 40, "bulk AW behind an unfinished W burst");
    w_ready_percent = 100;
    wait_idle();
    order = '{bulk[0], critical[0], bulk[1]};
    expect_order(aw_log, order, "AW order with W held");
    expect_order(w_log, order, "W burst order");

    crit_beside_front();
    crit_beside_write_data();
    default_knobs();
    run_random(60);
  endtask

  // A bulk read waits at the VC 1 front for converter room, which comes back
  // in the cycle a critical read head crosses the link. The critical read
  // goes straight to AR in that cycle and the bulk read follows it.
  task automatic crit_beside_front();
    tgt_piece bulk[$];
    tgt_piece critical[$];
    tgt_piece order[$];
    wait_idle();
    default_knobs();
    gap_percent = 0;
    ar_ready_percent = 100;
    room_percent = 0;
    ar_log.delete();
    burst(1 % Nodes, 5, 0, 0, page_addr(48, 0), 3, 3, BurstIncr, bulk);
    send(bulk);
    while (bulk[0].head_cycle == 0 || now < bulk[0].head_cycle + 3) @(posedge clk);
    expect_not_shown(bulk[0], 4, "bulk read without converter room");
    burst(2 % Nodes, 6, 0, 1, page_addr(49, 0), 3, 0, BurstIncr, critical);
    room_percent = 100;
    send(critical);
    wait_idle();
    if (critical[0].shown_cycle != critical[0].head_cycle + 1)
      fail($sformatf("critical read beside a bulk read at the front: ARVALID %0d cycles after its head, expected 1",
                     critical[0].shown_cycle - critical[0].head_cycle));
    order = '{critical[0], bulk[0]};
    expect_order(ar_log, order, "AR order of a critical head on the link and a bulk read at the front");
  endtask

  // Critical read heads sent right after data flits of bulk writes. Each goes
  // straight to AR while VC 1 dispatches its data, and both VCs raise their
  // credit in the next cycle.
  task automatic crit_beside_write_data();
    tgt_piece writes[$];
    tgt_piece reads[$];
    tgt_piece batch[$];
    int beside;
    wait_idle();
    default_knobs();
    gap_percent = 0;
    ar_ready_percent = 100;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    inj_ready_percent = '{100, 100};
    crit_after_data = 1;
    foreach (credit_log[v]) credit_log[v].delete();
    credit_log_on = 1;
    for (int k = 0; k < 3; k++) begin
      burst((1 + k) % Nodes, 2, 1, 0, page_addr(56 + k, 0), log2i(FlitBytes), 15, BurstIncr, batch);
      writes.push_back(batch[0]);
    end
    for (int k = 0; k < 6; k++) begin
      burst(0, 7, 0, 1, page_addr(64 + k, 0), 3, 0, BurstIncr, batch);
      reads.push_back(batch[0]);
    end
    send(writes);
    send(reads);
    wait_idle();
    credit_log_on = 0;
    beside = 0;
    foreach (reads[k]) begin
      longint next = reads[k].head_cycle + 1;
      if (reads[k].shown_cycle != next)
        fail($sformatf("critical read %0d beside bulk write data: ARVALID %0d cycles after its head, expected 1",
                       k, reads[k].shown_cycle - reads[k].head_cycle));
      if (!credit_log[0].exists(next))
        fail($sformatf("critical read %0d taken off the link without its credit in the next cycle", k));
      if (credit_log[1].exists(next)) beside++;
    end
    if (beside == 0) fail("no critical read head crossed the link while VC 1 dispatched a flit");
    $display("critical reads beside VC 1 dispatches: %0d of %0d", beside, reads.size());
    crit_after_data = 0;
  endtask

  // Split writes whose pieces get chosen BRESPs, then random writes with many errors
  task automatic test_merge();
    logic [1:0] plans[$][$];
    plans.push_back('{Okay, SlvErr, Okay});
    plans.push_back('{SlvErr, DecErr, Okay});
    plans.push_back('{DecErr, SlvErr});
    plans.push_back('{Okay, Okay, Okay});
    plans.push_back('{ExOkay, Okay});
    plans.push_back('{ExOkay, SlvErr});
    plans.push_back('{Okay, Okay, DecErr});
    plans.push_back('{SlvErr, SlvErr, SlvErr});
    plans.push_back('{Okay, DecErr, DecErr, SlvErr});
    plans.push_back('{ExOkay, ExOkay});
    for (int round = 0; round < 2; round++)
      foreach (plans[k]) begin
        tgt_piece pieces[$];
        int n = plans[k].size();
        int src = (k + round) % Nodes;
        bit crit = (k + round) % 3 == 0;
        addr_t a = page_addr(100 + 20 * round + k, 0);
        burst(src, k % Lids, 1, crit, a, log2i(FlitBytes), 16 * n - 1, BurstIncr, pieces);
        if (pieces.size() != n) fail("merge plan does not match the split");
        foreach (pieces[i]) err_override[longint'(pieces[i].addr >> 6)] = plans[k][i];
        send(pieces);
      end
    wait_idle();
    write_percent = 90;
    err_per_mille = 300;
    exokay_per_mille = 60;
    run_random(150);
  endtask

  // Fill every return-ID table from every source, then bring more requests
  task automatic test_retid_full();
    tgt_piece rd_bulk[$];
    tgt_piece wr_bulk[Nodes][$];
    tgt_piece rd_crit[$];
    tgt_piece wr_crit[Nodes][$];
    tgt_piece batch[$];
    tgt_piece late_rd[$];
    tgt_piece late_wr[$];
    int ids[Tables][$];
    gap_percent = 0;
    for (int id = 0; id < 2 * Share; id++) begin
      hold_r[id] = 1;
      hold_b[id] = 1;
    end
    for (int s = 0; s < Nodes; s++) begin
      burst(s, 1, 0, 0, page_addr(200 + s, 0), 3, 0, BurstIncr, batch);
      rd_bulk.push_back(batch[0]);
      send(batch);
      burst(s, 2, 1, 0, page_addr(300 + s, 0), log2i(FlitBytes), 47, BurstIncr, wr_bulk[s]);
      batch = '{wr_bulk[s][0]};
      send(batch);
      burst(s, 3, 0, 1, page_addr(400 + s, 0), 3, 0, BurstIncr, batch);
      rd_crit.push_back(batch[0]);
      send(batch);
      burst(s, 4, 1, 1, page_addr(500 + s, 0), log2i(FlitBytes), 31, BurstIncr, wr_crit[s]);
      batch = '{wr_crit[s][0]};
      send(batch);
    end
    foreach (rd_bulk[s]) wait_shown(rd_bulk[s], 2000, "bulk read filling the table");
    foreach (rd_crit[s]) wait_shown(rd_crit[s], 2000, "critical read filling the table");
    for (int s = 0; s < Nodes; s++) begin
      wait_shown(wr_bulk[s][0], 2000, "bulk write filling the table");
      wait_shown(wr_crit[s][0], 2000, "critical write filling the table");
    end
    for (int s = 0; s < Nodes; s++) begin
      if (rd_bulk[s].axi_id != s || rd_crit[s].axi_id != Share + s ||
          wr_bulk[s][0].axi_id != s || wr_crit[s][0].axi_id != Share + s)
        fail($sformatf("source %0d got IDs %0d %0d %0d %0d, expected entry %0d of each table", s,
                       rd_bulk[s].axi_id, wr_bulk[s][0].axi_id, rd_crit[s].axi_id,
                       wr_crit[s][0].axi_id, s));
    end

    // Answer the first pieces of the two pairs whose later pieces come next. Their
    // entries stay taken, because both bursts are unfinished.
    hold_b.delete(1);
    hold_b.delete(Share);
    wait_answered(wr_bulk[1][0], 2000);
    wait_answered(wr_crit[0][0], 2000);
    hold_b[1] = 1;
    hold_b[Share] = 1;

    // A bulk read of a new pair must wait on VC 1, with a later write piece behind it
    burst(0, 5, 0, 0, page_addr(600, 0), 3, 0, BurstIncr, late_rd);
    send(late_rd);
    batch = '{wr_bulk[1][1]};
    send(batch);
    // VC 0 keeps moving for pairs that hold an entry, then a new critical pair waits
    batch = '{wr_crit[0][1]};
    send(batch);
    burst(2 % Nodes, 6, 1, 1, page_addr(601, 0), log2i(FlitBytes), 3, BurstIncr, late_wr);
    send(late_wr);
    wait_shown(wr_crit[0][1], 400, "later piece of a critical write holding its entry");
    repeat (300) begin
      @(posedge clk);
      if (late_rd[0].shown_cycle != 0 || wr_bulk[1][1].head_cycle != 0 || late_wr[0].shown_cycle != 0)
        fail("a request of a new pair went ahead with its table full");
    end
    if (credits[1] == Depth) fail("bulk read waiting for an entry has left the ejection buffer");
    if (credits[0] == Depth) fail("critical write waiting for an entry has left the ejection buffer");

    // Freeing one entry of each table lets the waiting pairs in
    hold_r.delete(0);
    wait_shown(late_rd[0], 2000, "bulk read after an entry was freed");
    if (late_rd[0].axi_id != 0) fail($sformatf("freed entry 0, waiting read got ID %0d", late_rd[0].axi_id));
    wait_shown(wr_bulk[1][1], 2000, "later bulk write piece");
    hold_b.delete(Share);
    wait_shown(late_wr[0], 2000, "critical write after an entry was freed");
    if (late_wr[0].axi_id != Share)
      fail($sformatf("freed critical entry 0, waiting write got ID %0d", late_wr[0].axi_id));

    // Release everything and finish every burst
    hold_r.delete();
    hold_b.delete();
    for (int s = 0; s < Nodes; s++) begin
      batch.delete();
      for (int k = (s == 1 ? 2 : 1); k < wr_bulk[s].size(); k++) batch.push_back(wr_bulk[s][k]);
      for (int k = (s == 0 ? 2 : 1); k < wr_crit[s].size(); k++) batch.push_back(wr_crit[s][k]);
      send(batch);
    end
    wait_idle();

    // Then keep the tables full with slow answers from many pairs
    default_knobs();
    latency_min = 100;
    latency_max = 400;
    gap_percent = 0;
    long_percent = 30;
    run_random(Nodes * 16);
    for (int t = 0; t < Tables; t++)
      if (table_peak[t] < Share)
        fail($sformatf("table %0d never filled (%0d of %0d entries)", t, table_peak[t], Share));
  endtask

  // Later requests of pairs that hold entries in full tables, with the write
  // trackers of each class taken in turn
  task automatic test_retid_hold();
    int per_pair = WriteTrackers / Nodes;
    tgt_piece writes[2][Nodes][$];
    int sent[2][Nodes];
    tgt_piece batch[$];
    tgt_piece filling[$];
    tgt_piece fits;
    tgt_piece blocked;
    tgt_piece freed;
    longint due;
    if (Share != Nodes || WriteTrackers % Nodes != 0)
      fail($sformatf("retid_hold needs one entry per source and the %0d trackers shared evenly, the build has %0d sources and %0d entries",
                     WriteTrackers, Nodes, Share));
    gap_percent = 0;
    for (int id = 0; id < 2 * Share; id++) begin
      hold_r[id] = 1;
      hold_b[id] = 1;
    end

    // Fill every table, and every tracker with the first pieces of one burst per pair
    for (int s = 0; s < Nodes; s++) begin
      burst(s, 1, 0, 0, page_addr(200 + s, 0), 3, 0, BurstIncr, batch);
      send(batch);
      filling.push_back(batch[0]);
      for (int c = 0; c < 2; c++) begin
        burst(s, 2 + c, 1, c, page_addr(300 + 2 * s + c, 0), log2i(FlitBytes),
              16 * (per_pair + 1) - 1, BurstIncr, writes[c][s]);
        batch.delete();
        for (int k = 0; k < per_pair; k++) batch.push_back(writes[c][s][k]);
        send(batch);
        foreach (batch[k]) filling.push_back(batch[k]);
        sent[c][s] = per_pair;
      end
    end
    foreach (filling[k]) wait_shown(filling[k], 2000, "request filling a table");
    foreach (filling[k])
      if (filling[k].write) wait_issued(filling[k], 2000, "write piece taking a tracker");
    expect_table_full(table_of(0, 0), "after the fill");
    expect_table_full(table_of(1, 0), "after the fill");
    expect_table_full(table_of(1, 1), "after the fill");
    for (int c = 0; c < 2; c++)
      if (writes_out[c] != WriteTrackers)
        fail($sformatf("fill left %0d %s write pieces awaiting BRESP, expected %0d", writes_out[c],
                       c ? "critical" : "bulk", WriteTrackers));

    burst(Nodes - 1, 1, 0, 0, page_addr(250, 0), 3, 0, BurstIncr, batch);
    send(batch);
    wait_shown(batch[0], 200, "read of a pair holding an entry in a full table");

    for (int c = 0; c < 2; c++) begin
      string kind = c ? "critical" : "bulk";

      // One BRESP back frees a tracker but no entry, and a later piece takes the tracker
      answer_one(writes[c][0][0].axi_id, 2000, freed);
      expect_table_full(table_of(1, c), $sformatf("%s write with one tracker free", kind));
      fits = writes[c][Nodes-1][per_pair];
      batch = '{fits};
      send(batch);
      sent[c][Nodes-1]++;
      wait_shown(fits, 200, $sformatf("later %s write piece of a pair holding an entry, %0d pieces awaiting BRESP",
                                      kind, WriteTrackers - 1));
      wait_issued(fits, 2000, $sformatf("later %s write piece", kind));

      // Every tracker taken, so the next later piece waits
      blocked = writes[c][Nodes-2][per_pair];
      batch = '{blocked};
      send(batch);
      sent[c][Nodes-2]++;
      expect_not_shown(blocked, 300, $sformatf("later %s write piece with %0d pieces awaiting BRESP",
                                               kind, WriteTrackers));
      if (writes_out[c] != WriteTrackers)
        fail($sformatf("%0d %s write pieces awaiting BRESP while one waits for a tracker, expected %0d",
                       writes_out[c], kind, WriteTrackers));
      expect_table_full(table_of(1, c), $sformatf("%s write waiting for a tracker", kind));

      // Until one BRESP comes back
      answer_one(writes[c][1][0].axi_id, 2000, freed);
      wait_shown(blocked, 2000, $sformatf("later %s write piece after a tracker was freed", kind));
      due = (freed.b_cycle > blocked.staged_cycle ? freed.b_cycle : blocked.staged_cycle) + WakeCycles;
      if (blocked.shown_cycle > due)
        fail($sformatf("later %s write piece presented in cycle %0d, BRESP in cycle %0d, staged in cycle %0d, due by cycle %0d",
                       kind, blocked.shown_cycle, freed.b_cycle, blocked.staged_cycle, due));
      wait_issued(blocked, 2000, $sformatf("later %s write piece", kind));
    end

    // Release everything and finish every burst
    hold_r.delete();
    hold_b.delete();
    b_let.delete();
    for (int s = 0; s < Nodes; s++)
      for (int c = 0; c < 2; c++) begin
        batch.delete();
        for (int k = sent[c][s]; k < writes[c][s].size(); k++) batch.push_back(writes[c][s][k]);
        send(batch);
      end
    wait_idle();
  endtask

  task automatic test_staging_full();
    tgt_piece reads[$];
    tgt_piece critical[$];
    tgt_piece writes[$];
    tgt_piece batch[$];
    int fit = (RespSlots - CritSlots) / 16;

    // Response staging: bulk reads fill their share while the local input is slow
    gap_percent = 0;
    ar_ready_percent = 100;
    r_valid_percent = 100;
    latency_min = 1;
    latency_max = 4;
    inj_ready_percent = '{0, 0};
    for (int k = 0; k < fit + 2; k++) begin
      full_piece(k % Nodes, 1 + k / Nodes, 0, 0, 700 + k, batch);
      reads.push_back(batch[0]);
    end
    send(reads);
    for (int k = 0; k < fit; k++) wait_shown(reads[k], 1000, "bulk read within the bulk share");
    expect_not_shown(reads[fit], 200, "bulk read beyond the bulk share");
    if (bulk_beats_peak != RespSlots - CritSlots)
      fail($sformatf("bulk reads held %0d staging beats, the share is %0d", bulk_beats_peak,
                     RespSlots - CritSlots));

    // Critical reads take the reserve and queue for room without holding VC 0
    for (int k = 0; k < Share; k++) begin
      full_piece(k % Nodes, 8 + k / Nodes, 0, 1, 800 + k, batch);
      critical.push_back(batch[0]);
    end
    send(critical);
    wait_shown(critical[0], 1000, "critical read in the reserve");
    foreach (critical[k]) wait_staged(critical[k], 1000, "critical read waiting for staging room");
    burst(0, 12, 1, 1, page_addr(900, 0), log2i(FlitBytes), 3, BurstIncr, batch);
    send(batch);
    wait_shown(batch[0], 1000, "critical write behind queued critical reads");
    expect_not_shown(critical[1], 100, "second critical read without staging room");
    inj_ready_percent = '{30, 30};
    wait_idle();

    // Write staging: two bulk packets fit, and the credit of the second tail is held while the
    // share has no room for a third, so the third head is never sent. The critical share takes one.
    aw_ready_percent = 0;
    w_ready_percent = 0;
    inj_ready_percent = '{100, 100};
    for (int k = 0; k < 3; k++) begin
      full_piece(k % Nodes, 2 + k / Nodes, 1, 0, 1000 + k, batch);
      writes.push_back(batch[0]);
    end
    send(writes);
    wait_staged(writes[0], 500, "first bulk write");
    repeat (500) begin
      if (writes[1].flits_out == 16) break;
      @(posedge clk);
    end
    wait_cycles(100);
    if (writes[1].flits_out != 16)
      fail($sformatf("second bulk write with %0d flits credited, expected all but its tail", writes[1].flits_out));
    if (writes[2].head_cycle != 0) fail("third bulk write sent while the bulk share has no room for it");
    // The critical share holds WrStageCrit beats, so one full piece more than fits must wait
    critical.delete();
    for (int k = 0; k <= WrCritSlots / 16; k++) begin
      full_piece((3 + k) % Nodes, 9 + k / Nodes, 1, 1, 1100 + k, batch);
      critical.push_back(batch[0]);
    end
    send(critical);
    for (int k = 0; k < WrCritSlots / 16; k++)
      wait_staged(critical[k], 500, "critical write beside a full bulk share");
    wait_cycles(100);
    if (critical[$].head_cycle == 0 || critical[$].flits_out == 17)
      fail("full critical write beyond the critical share not waiting in the ejection buffer");
    aw_ready_percent = 50;
    w_ready_percent = 50;
    wait_idle();

    default_knobs();
    inj_ready_percent = '{15, 15};
    long_percent = 40;
    run_random(80);
  endtask

  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      if (round == 1) begin
        inj_ready_percent = '{20, 20};
        ar_ready_percent = 30;
      end
      bursts_left = 1000;
      wait_cycles($urandom_range(1500, 300));
      reset_dut(4 + round);
      default_knobs();
    end

    // Port resets alone, in mid-traffic, with an access right after each
    for (int round = 0; round < 3; round++) begin
      bursts_left = 1000;
      wait_cycles($urandom_range(800, 200));
      port_down = 1;
      wait_cycles(2 + 3 * round);
      port_down = 0;
      while (answering) @(posedge clk);
    end
    bursts_left = 0;
    run_random(150);
  endtask

  task automatic test_errors();
    err_per_mille = 200;
    exokay_per_mille = 40;
    unknown_per_mille = 8;
    run_random(200);

    // Dropped R and B in most cycles, often together and back to back, beside
    // failed responses of the traffic
    unknown_per_mille = 600;
    run_random(60);
    unknown_per_mille = 0;
    wait_cycles(20);

    // Responses with IDs in the table range while nothing is outstanding
    @(posedge clk);
    axi_rsp.b_valid <= 1'b1;
    axi_rsp.b <= '{id: 8'(0), resp: Okay};
    b_busy = 1;
    b_bogus = 1;
    @(posedge clk);
    axi_rsp.r_valid <= 1'b1;
    axi_rsp.r <= '{id: 8'(Share), data: random_data(), resp: Okay, last: 1'b1};
    r_busy = 1;
    r_bogus = 1;
    wait_cycles(20);
    run_random(50);
  endtask

  // Critical writes and reads while a bulk W burst stalls on WREADY. The writes
  // leave VC 0 into their staging share and the reads reach AR behind them.
  task automatic test_crit_during_bulk_w();
    tgt_piece bulk[$];
    tgt_piece batch[$];
    tgt_piece writes[$];
    tgt_piece reads[$];
    tgt_piece order[$];
    gap_percent = 0;
    ar_ready_percent = 100;
    aw_ready_percent = 100;
    w_ready_percent = 0;
    inj_ready_percent = '{100, 100};
    aw_log.delete();
    w_log.delete();
    full_piece(0, 1, 1, 0, 1200, bulk);
    send(bulk);
    wait_shown(bulk[0], 500, "bulk AW");
    for (int k = 0; k < 8; k++) begin
      burst(k % Nodes, 4, 1, 1, page_addr(1210 + k, 0), log2i(FlitBytes), k % 4, BurstIncr, batch);
      writes.push_back(batch[0]);
      send(batch);
      burst(k % Nodes, 8, 0, 1, page_addr(1230 + k, 0), 3, k % 4, BurstIncr, batch);
      reads.push_back(batch[0]);
      send(batch);
    end
    foreach (writes[k]) wait_staged(writes[k], 300, "critical write while a bulk W burst stalls");
    foreach (reads[k]) wait_shown(reads[k], 300, "critical read behind critical writes");
    if (bulk[0].w_taken != 0) fail("bulk W burst moved while WREADY was low");
    wait_cycles(50);
    w_ready_percent = 100;
    wait_idle();
    order = '{bulk[0]};
    foreach (writes[k]) order.push_back(writes[k]);
    expect_order(aw_log, order, "AW order");
    expect_order(w_log, order, "W burst order");
    default_knobs();
    run_random(60);
  endtask

  // The critical write staging share filled exactly and drained. With every
  // critical tracker taken no critical AW is presented, so the share holds
  // exactly WrStageCrit beats, and the next head waits on VC 0.
  task automatic test_crit_staging();
    tgt_piece out[$];
    tgt_piece staged[$];
    tgt_piece batch[$];
    tgt_piece order[$];
    tgt_piece late;
    int beats;
    gap_percent = 0;
    w_ready_percent = 100;
    aw_ready_percent = 100;
    for (int id = Share; id < 2 * Share; id++) hold_b[id] = 1;
    for (int k = 0; k < WriteTrackers; k++) begin
      burst(k % Nodes, 1, 1, 1, page_addr(1300 + k, 0), log2i(FlitBytes), 0, BurstIncr, batch);
      out.push_back(batch[0]);
      send(batch);
    end
    foreach (out[k]) wait_issued(out[k], 1000, "critical write taking a tracker");
    if (writes_out[1] != WriteTrackers)
      fail($sformatf("%0d critical writes awaiting BRESP, expected %0d", writes_out[1], WriteTrackers));
    beats = 0;
    for (int k = 0; beats < WrCritSlots; k++) begin
      int n = (WrCritSlots - beats >= 4) ? 4 : WrCritSlots - beats;
      burst(k % Nodes, 1, 1, 1, page_addr(1400 + k, 0), log2i(FlitBytes), n - 1, BurstIncr, batch);
      staged.push_back(batch[0]);
      send(batch);
      beats += n;
    end
    burst(0, 1, 1, 1, page_addr(1500, 0), log2i(FlitBytes), 0, BurstIncr, batch);
    late = batch[0];
    send(batch);
    foreach (staged[k]) wait_staged(staged[k], 1000, "critical write within the critical share");
    wait_cycles(100);
    if (late.flits_out != 0)
      fail($sformatf("critical write beyond a full critical share left VC 0 (%0d flits out)",
                     late.flits_out));
    foreach (staged[k]) if (staged[k].shown_cycle != 0) fail("critical AW presented with every tracker taken");
    hold_b.delete();
    wait_idle();

    // With AWREADY low the first AW is presented and its W beat taken, the
    // second waits in the AW buffer with its beat read out into the W buffer
    // but not shown, and the third waits for that W burst. Both freed their
    // slots, and the AW queue still has room for a write in every slot.
    aw_ready_percent = 0;
    aw_log.delete();
    staged.delete();
    for (int k = 0; k < WrCritSlots + 3; k++) begin
      burst(k % Nodes, 2, 1, 1, page_addr(1600 + k, 0), log2i(FlitBytes), 0, BurstIncr, batch);
      staged.push_back(batch[0]);
      send(batch);
    end
    late = staged.pop_back();
    foreach (staged[k]) wait_staged(staged[k], 2000, "one-beat critical write behind an AW held");
    wait_cycles(100);
    if (late.flits_out != 0) fail("one-beat critical write beyond a full critical share left VC 0");
    if (staged[0].w_taken != 1) fail("W beat of the presented critical AW not taken");
    if (staged[1].w_taken != 0 || w_shown) fail("W beat shown before its AW reached the head");
    aw_ready_percent = 100;
    wait_idle();
    order = staged;
    order.push_back(late);
    expect_order(aw_log, order, "AW order after the share filled");
    default_knobs();
    run_random(60);
  endtask

  // A critical read that waits in the critical read queue for response staging
  // is presented before later critical reads that would fit, of its own pair too.
  task automatic test_crit_read_order();
    tgt_piece first[$];
    tgt_piece queued[$];
    tgt_piece batch[$];
    tgt_piece shorter[$];
    tgt_piece order[$];
    gap_percent = 0;
    ar_ready_percent = 100;
    inj_ready_percent = '{100, 100};
    ar_log.delete();
    burst(0, 3, 0, 1, page_addr(1700, 0), log2i(FlitBytes), 12, BurstIncr, first);
    hold_r[Share] = 1;
    send(first);
    wait_shown(first[0], 200, "critical read of 13 beats");
    burst(1 % Nodes, 4, 0, 1, page_addr(1701, 0), log2i(FlitBytes), 3, BurstIncr, queued);
    send(queued);
    for (int k = 0; k < 6; k++) begin
      burst((k % 2 == 0) ? 1 % Nodes : (2 + k) % Nodes, 4, 0, 1, page_addr(1710 + k, 0),
            log2i(FlitBytes), 0, BurstIncr, batch);
      shorter.push_back(batch[0]);
      send(batch);
    end
    foreach (shorter[k]) wait_staged(shorter[k], 300, "one-beat critical read joining the queue");
    expect_not_shown(queued[0], 100, "critical read of 4 beats without staging room");
    foreach (shorter[k]) if (shorter[k].shown_cycle != 0) fail("one-beat critical read overtook a queued one");
    hold_r.delete();
    wait_idle();
    order = '{first[0], queued[0]};
    foreach (shorter[k]) order.push_back(shorter[k]);
    expect_order(ar_log, order, "critical AR order");
    default_knobs();
    run_random(60);
  endtask

  // A short port reset with 16 critical writes outstanding and 20 one-beat
  // critical writes staged behind them. The staged ones are answered with
  // SLVERR and never presented, and VC 0 keeps moving during the reset.
  task automatic test_port_reset_writes();
    tgt_piece out[$];
    tgt_piece staged[$];
    tgt_piece during[$];
    tgt_piece after[$];
    tgt_piece batch[$];
    gap_percent = 0;
    w_ready_percent = 100;
    aw_ready_percent = 100;
    ar_ready_percent = 100;
    inj_ready_percent = '{100, 100};
    for (int id = Share; id < 2 * Share; id++) hold_b[id] = 1;
    for (int k = 0; k < WriteTrackers; k++) begin
      burst(k % Nodes, 5, 1, 1, page_addr(1800 + k, 0), log2i(FlitBytes), 0, BurstIncr, batch);
      out.push_back(batch[0]);
      send(batch);
    end
    foreach (out[k]) wait_issued(out[k], 1000, "critical write taking a tracker");
    for (int k = 0; k < 20; k++) begin
      burst(k % Nodes, 5, 1, 1, page_addr(1900 + k, 0), log2i(FlitBytes), 0, BurstIncr, batch);
      staged.push_back(batch[0]);
      send(batch);
    end
    foreach (staged[k]) wait_staged(staged[k], 1000, "critical write waiting for a tracker");
    dropped_writes = 0;
    @(posedge clk);
    port_down = 1;
    wait_cycles(2);
    port_down = 0;
    for (int k = 0; k < 4; k++) begin
      burst(k % Nodes, 5, 1, 1, page_addr(1950 + k, 0), log2i(FlitBytes), 0, BurstIncr, batch);
      during.push_back(batch[0]);
      burst(k % Nodes, 7, 0, 1, page_addr(1960 + k, 0), 3, 0, BurstIncr, batch);
      during.push_back(batch[0]);
    end
    send(during);
    foreach (during[k]) wait_staged(during[k], 12 + 3 * k, "critical request while the port is in reset");
    while (answering) @(posedge clk);
    hold_b.delete();
    wait_idle();
    foreach (staged[k])
      if (!staged[k].dropped) fail($sformatf("staged critical write %0d not dropped at the port reset", k));
    if (dropped_writes < 20) fail($sformatf("%0d writes dropped, expected at least 20", dropped_writes));

    // Requests right after the reset ends go to the subordinate as usual
    burst(0, 8, 1, 1, page_addr(1970, 0), log2i(FlitBytes), 1, BurstIncr, batch);
    after.push_back(batch[0]);
    burst(1 % Nodes, 8, 0, 0, page_addr(1971, 0), 3, 1, BurstIncr, batch);
    after.push_back(batch[0]);
    send(after);
    foreach (after[k]) wait_shown(after[k], 200, "request after the port reset");
    wait_idle();
    default_knobs();
    run_random(60);
  endtask

  // A subordinate that takes an AW only after its W burst, with several AWs
  // waiting in the target. A W beat must never come before its AW is shown.
  task automatic test_w_before_aw();
    tgt_piece batch[$];
    tgt_piece order[$];
    gap_percent = 0;
    aw_after_wlast = 1;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    aw_log.delete();
    w_log.delete();
    for (int k = 0; k < 2; k++) begin
      burst(k, 3, 1, 0, page_addr(2000 + k, 0), log2i(FlitBytes), 3, BurstIncr, batch);
      order.push_back(batch[0]);
      send(batch);
    end
    burst(2 % Nodes, 4, 1, 1, page_addr(2010, 0), log2i(FlitBytes), 1, BurstIncr, batch);
    send(batch);
    wait_idle();
    if (aw_log.size() != 3) fail($sformatf("%0d AWs taken, expected 3", aw_log.size()));
    expect_order(w_log, aw_log, "W bursts in AW order");
    write_percent = 80;
    aw_ready_percent = 60;
    w_ready_percent = 70;
    bursts_left = 1000;
    wait_cycles(600);
    port_down = 1;
    wait_cycles(3);
    port_down = 0;
    wait_cycles(600);
    bursts_left = 0;
    run_random(80);
  endtask

  task automatic finish_test();
    bursts_left = 0;
    wait_idle();
    wait_cycles(100);
    if (credits[0] != Depth || credits[1] != Depth)
      fail($sformatf("credits at the end: VC 0 %0d, VC 1 %0d", credits[0], credits[1]));
    if (ar_shown || aw_shown || w_order.size() > 0) fail("AXI requests left at the end");
    check_errors_owed();
    $display("node %0d, target width %0d bytes: %0d responses, reads %0d bulk %0d critical, writes %0d bulk %0d critical",
             TgtNode, TgtBytes, units_done, pieces_seen[0][0], pieces_seen[0][1], pieces_seen[1][0],
             pieces_seen[1][1]);
    $display("error events %0d, unknown-ID responses %0d, interleaved R beats %0d, most bulk staging beats %0d",
             err_events, unknown_ids, r_interleaved, bulk_beats_peak);
    $display("requests in the network-beat form at a narrow port %0d", beat_form_seen);
    $display("entries used at most %0d %0d %0d %0d, write flits staged at least %0d bulk %0d critical",
             table_peak[0], table_peak[1], table_peak[2], table_peak[3],
             wr_staged_peak[0], wr_staged_peak[1]);
    $display("write pieces awaiting BRESP at most %0d bulk %0d critical", writes_out_peak[0],
             writes_out_peak[1]);
    $display("writes dropped at a port reset %0d, made-up answers %0d", dropped_writes, made_answers);
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    int bursts;
    rst_n = 1'b1;
    reset_cycles = 0;
    now = 0;
    last_progress = 0;
    serial = 0;
    units_done = 0;
    err_events = 0;
    unknown_ids = 0;
    r_interleaved = 0;
    beat_form_seen = 0;
    bulk_beats_peak = 0;
    foreach (table_peak[t]) table_peak[t] = 0;
    wr_staged_peak = '{0, 0};
    writes_out_peak = '{0, 0};
    foreach (pieces_seen[i, j]) pieces_seen[i][j] = 0;
    dropped_writes = 0;
    made_answers = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 200000;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 300;
    ej_ctl = '0;
    ej_payload = '0;
    axi_rsp = '0;
    ep_in_reset = 1'b0;
    ar_room = 1'b1;
    aw_room = 1'b1;
    r_made = 1'b0;
    b_made = 1'b0;
    inj_allow = '0;
    inj_prefer = 1'b0;
    timestamp = '0;
    default_knobs();
    clear_model();
    #1 rst_n = 1'b0;
    reset_dut(5);
    case (test_name)
      "random": begin
        room_percent = 85;
        err_per_mille = 20;
        exokay_per_mille = 5;
        unknown_per_mille = 1;
        run_random(bursts);
      end
      "zero_load": test_zero_load();
      "read_rate": test_read_rate();
      "crit_first": test_crit_first();
      "merge": test_merge();
      "retid_full": test_retid_full();
      "retid_hold": test_retid_hold();
      "staging_full": test_staging_full();
      "reset": test_reset();
      "errors": test_errors();
      "crit_during_bulk_w": test_crit_during_bulk_w();
      "crit_staging": test_crit_staging();
      "crit_read_order": test_crit_read_order();
      "port_reset_writes": test_port_reset_writes();
      "w_before_aw": test_w_before_aw();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule

// Port tests of gx_noc_tb: narrow wrapping bursts, port clocks, saturation and read latency

  // Measurement counters
  typedef struct {
    longint first;
    longint last;
    longint w_beats;
    longint w_bytes;
    longint r_beats;
    longint r_bytes;
  } port_count_t;

  port_count_t init_count[Nodes];
  port_count_t tgt_count[Nodes];
  longint      inj_flits[Nodes][NumVcs];
  longint      inj_heads[Nodes][NumVcs];
  longint      ej_flits[Nodes][NumVcs];
  longint      ej_heads[Nodes][NumVcs];
  bit          measuring = 0;
  bit          monitors_started = 0;

  // Target port timing of the clock spread test
  longint      spread_cycles[Nodes];
  longint      spread_bubbles[Nodes];
  longint      spread_ready_low[Nodes];

  // Fill counts of the large random test, [node][initiator or target][read or write]
  int          read_beats_out[Nodes];
  int          rob_fills[Nodes];
  int          ids_out[Nodes][2][2];
  int          id_fills[Nodes][2][2];

  // Port clocks

  // Every asynchronous port gets its own average period from half to twice the mesh clock. On
  // each side one port runs at twice the mesh clock and one at half, the rest anywhere between.
  // A port_period plusarg puts them all at one period instead.
  function automatic void draw_port_clocks();
    int ports[$];
    int fixed;
    if (!$value$plusargs("jitter_pct=%d", jitter_pct)) jitter_pct = 3;
    if (!$value$plusargs("port_period=%d", fixed)) fixed = 0;
    for (int side = 0; side < 2; side++) begin
      ports.delete();
      for (int node = 0; node < Nodes; node++) begin
        if (side == 0 ? Cfg.InitAsync[node] : Cfg.TgtAsync[node]) ports.push_back(node);
      end
      ports.shuffle();
      foreach (ports[i]) begin
        int period;
        case (i)
          0: period = MeshPeriodPs / 2;
          1: period = 2 * MeshPeriodPs;
          default: period = $urandom_range(2 * MeshPeriodPs, MeshPeriodPs / 2);
        endcase
        if (fixed != 0) period = fixed;
        if (side == 0) spread_init_ps[ports[i]] = period;
        else spread_tgt_ps[ports[i]] = period;
      end
    end
    clocks_drawn = 1;
  endfunction

  // The mesh side drains the R crossing of a target port by one beat a mesh cycle, which is
  // m/p beats a port cycle at a port clock p above the mesh clock m, and sees a beat only once
  // its pointer has crossed, which we bound by four mesh cycles. We take the fastest period the
  // jitter allows, so the subordinate's estimate of the crossing never runs low.
  function automatic void set_rready_rule();
    for (int node = 0; node < Nodes; node++) begin
      real ratio;
      ratio = real'(tgt_period_ps(node)) * (100 - jitter_pct) / 100 / MeshPeriodPs;
      rready_drain[node] = Cfg.TgtAsync[node] && ratio < 1.0 ? ratio : -1.0;
      rready_lag[node] = int'($ceil(4.0 / ratio));
    end
  endfunction

  function automatic void report_port_clocks();
    for (int node = 0; node < Nodes; node++) begin
      if (!Cfg.InitAsync[node] && !Cfg.TgtAsync[node]) continue;
      $display("port clocks of node %0d: initiator %0s, target %0s", node,
               Cfg.InitAsync[node] ? $sformatf("%0d ps (%.2f x mesh)", init_period_ps(node),
                                               real'(MeshPeriodPs) / init_period_ps(node)) : "mesh",
               Cfg.TgtAsync[node] ? $sformatf("%0d ps (%.2f x mesh)", tgt_period_ps(node),
                                              real'(MeshPeriodPs) / tgt_period_ps(node)) : "mesh");
    end
  endfunction

  // Monitors

  function automatic void clear_counts();
    for (int node = 0; node < Nodes; node++) begin
      init_count[node] = '{default: 0};
      tgt_count[node] = '{default: 0};
      for (int vc = 0; vc < NumVcs; vc++) begin
        inj_flits[node][vc] = 0;
        inj_heads[node][vc] = 0;
        ej_flits[node][vc] = 0;
        ej_heads[node][vc] = 0;
      end
    end
  endfunction

  function automatic int strobe_bytes(logic [63:0] strb, int port_bytes);
    int count;
    count = 0;
    for (int lane = 0; lane < port_bytes; lane++) count += strb[lane];
    return count;
  endfunction

  // Network beats of a manager burst, packed as the interface specification says for a
  // modifiable burst from a port narrower than the flit
  function automatic int network_beats(gx_axi_ax_t ax, int port_bytes);
    longint flit;
    longint z;
    longint beats;
    longint window;
    longint stop;
    flit = Cfg.FlitWidth / 8;
    z = longint'(1) << ax.size;
    beats = longint'(ax.len) + 1;
    window = beats * z;
    if (port_bytes < flit && ax.cache[1] && ax.burst == 2'(BurstIncr)) begin
      stop = ax.addr - ax.addr % z + window;
      return int'((stop - 1) / flit - longint'(ax.addr) / flit + 1);
    end
    if (port_bytes < flit && ax.cache[1] && ax.burst == 2'(BurstWrap)) begin
      if (window <= flit) return 1;
      if (ax.addr % flit == 0) return int'(window / flit);
    end
    return int'(beats * (z > flit ? z / flit : 1));
  endfunction

  // A fill counts once on the way up to the limit, and again only after dropping to half
  function automatic void count_fill(int level, int limit, ref int fills);
    if (fills % 2 == 0 && level >= limit) fills++;
    else if (fills % 2 == 1 && level < limit / 2) fills++;
  endfunction

  // Data beats and bytes at one port, in its own clock cycles
  task automatic watch_port(int node, bit target);
    /*verilator no_inline_task*/
    int     sizes[int][$];
    int     beats[int][$];
    longint cycle;
    int     port_bytes;
    gx_axi_req512_t req;
    gx_axi_rsp512_t rsp;
    port_count_t count;
    port_bytes = target ? 8 << Cfg.TgtWidth[node] : 8 << Cfg.InitWidth[node];
    cycle = 0;
    forever begin
      if (target) @(posedge tgt_clk[node]);
      else @(posedge init_clk[node]);
      cycle++;
      req = target ? tgt_req[node] : init_req[node];
      rsp = target ? tgt_rsp[node] : init_rsp[node];
      if (!(target ? tgt_rst_n[node] : init_rst_n[node])) begin
        sizes.delete();
        beats.delete();
        if (!target) read_beats_out[node] = 0;
        continue;
      end
      count = target ? tgt_count[node] : init_count[node];

      if (req.ar_valid && rsp.ar_ready) begin
        sizes[int'(req.ar.id)].push_back(int'(req.ar.size));
        beats[int'(req.ar.id)].push_back(network_beats(req.ar, port_bytes));
        if (!target) read_beats_out[node] += beats[int'(req.ar.id)][$];
      end
      if (rsp.r_valid && req.r_ready && sizes.exists(int'(rsp.r.id))
          && sizes[int'(rsp.r.id)].size() != 0) begin
        if (measuring) begin
          count.r_beats++;
          count.r_bytes += 1 << sizes[int'(rsp.r.id)][0];
          if (count.first == 0) count.first = cycle;
          count.last = cycle;
        end
        if (rsp.r.last) begin
          void'(sizes[int'(rsp.r.id)].pop_front());
          if (!target) read_beats_out[node] -= beats[int'(rsp.r.id)].pop_front();
        end
      end
      if (req.w_valid && rsp.w_ready && measuring) begin
        count.w_beats++;
        count.w_bytes += strobe_bytes(req.w.strb, port_bytes);
        if (count.first == 0) count.first = cycle;
        count.last = cycle;
      end
      if (measuring) begin
        if (target) tgt_count[node] = count;
        else init_count[node] = count;
      end

      if (!target) count_fill(read_beats_out[node], Cfg.RobSlots, rob_fills[node]);
    end
  endtask

  // Distinct IDs in flight at a port in one direction, bulk only at a target port. The
  // initiator's ID table holds NumIds of them, and a target's return-ID table RetIdShare.
  task automatic watch_ids(int node, bit target, bit write);
    /*verilator no_inline_task*/
    int count[int];
    int id;
    int limit;
    bit request;
    bit response;
    gx_axi_req512_t req;
    gx_axi_rsp512_t rsp;
    limit = target ? Cfg.RetIdShare : Cfg.NumIds;
    forever begin
      if (target) @(posedge tgt_clk[node]);
      else @(posedge init_clk[node]);
      req = target ? tgt_req[node] : init_req[node];
      rsp = target ? tgt_rsp[node] : init_rsp[node];
      if (!(target ? tgt_rst_n[node] : init_rst_n[node])) begin
        count.delete();
        ids_out[node][target][write] = 0;
        continue;
      end
      request = write ? req.aw_valid && rsp.aw_ready : req.ar_valid && rsp.ar_ready;
      response = write ? rsp.b_valid && req.b_ready : rsp.r_valid && req.r_ready && rsp.r.last;
      if (request) begin
        id = int'(write ? req.aw.id : req.ar.id);
        if (!target || id < Cfg.RetIdShare) begin
          if (!count.exists(id)) count[id] = 0;
          if (count[id] == 0) ids_out[node][target][write]++;
          count[id]++;
        end
      end
      if (response) begin
        id = int'(write ? rsp.b.id : rsp.r.id);
        if (count.exists(id) && count[id] > 0) begin
          count[id]--;
          if (count[id] == 0) ids_out[node][target][write]--;
        end
      end
      count_fill(ids_out[node][target][write], limit, id_fills[node][target][write]);
    end
  endtask

  // Flits on the local links, from the injection and ejection ports of the mesh
  task automatic watch_links();
    /*verilator no_inline_task*/
    gx_flit_ctl_t flit;
    forever begin
      @(posedge clk);
      if (!measuring || !rst_n) continue;
`ifdef GX_NO_PROBES
      fail("the flits on the local links are internal signals, which a netlist does not keep");
`else
      for (int node = 0; node < Nodes; node++) begin
        flit = dut.u_mesh.inj_ctl[node];
        if (flit.valid) begin
          inj_flits[node][flit.vc]++;
          if (flit.head) inj_heads[node][flit.vc]++;
        end
        flit = dut.u_mesh.ej_ctl[node];
        if (flit.valid) begin
          ej_flits[node][flit.vc]++;
          if (flit.head) ej_heads[node][flit.vc]++;
        end
      end
`endif
    end
  endtask

  // Grandchildren of the calling process, so that a later wait fork there does not wait for them
  task automatic start_monitors();
    if (monitors_started) return;
    monitors_started = 1;
    for (int node = 0; node < Nodes; node++) begin
      read_beats_out[node] = 0;
      rob_fills[node] = 0;
      for (int side = 0; side < 2; side++) begin
        for (int write = 0; write < 2; write++) begin
          ids_out[node][side][write] = 0;
          id_fills[node][side][write] = 0;
        end
      end
    end
    clear_counts();
    fork
      begin
        for (int node = 0; node < Nodes; node++) begin
          fork
            automatic int n = node;
            watch_port(n, 0);
            watch_port(n, 1);
            watch_ids(n, 0, 0);
            watch_ids(n, 0, 1);
            watch_ids(n, 1, 0);
            watch_ids(n, 1, 1);
          join_none
        end
        fork
          watch_links();
        join_none
      end
    join
  endtask

  function automatic real per_packet(longint flits, longint heads);
    return heads == 0 ? 0.0 : real'(flits) / heads;
  endfunction

  function automatic real per_cycle(longint bytes, port_count_t count);
    return count.last == 0 ? 0.0 : real'(bytes) / (count.last - count.first + 1);
  endfunction

  // Narrow wrapping bursts

  function automatic logic [3:0] pick_cache(bit modifiable);
    logic [3:0] cache_modifiable[8] = '{4'b0010, 4'b0011, 4'b0110, 4'b0111, 4'b1010, 4'b1011,
                                        4'b1110, 4'b1111};
    return modifiable ? cache_modifiable[$urandom_range(7)] : 4'($urandom_range(1));
  endfunction

  // A WRAP burst of `beats` beats of 2**size bytes starting `start` beats into its window
  function automatic gx_txn_t wrap_burst(int node, bit write, int target, int size, int beats,
                                         int start, bit modifiable);
    gx_txn_t txn;
    longint page;
    int window;
    page = mapped_pages[target][node];
    txn = make_burst(node, Nodes, write, page, port_bytes(Cfg.InitWidth[node]),
                     id_map[node][$urandom_range(3)]);
    window = beats << size;
    txn.burst = BurstWrap;
    txn.size = size;
    txn.len = beats - 1;
    txn.addr = (page << 12) + longint'($urandom_range(4096 / window - 1) * window + (start << size));
    txn.cache = pick_cache(modifiable);
    txn.lock = 0;
    txn.qos = 0;
    txn.strobe_mode = (start + beats + size) % 3;
    return txn;
  endfunction

  // The 512-bit targets and one flit-width target of each clocking
  function automatic void wrap_targets(output int wide[$], output int flit[$]);
    bit have_mesh;
    bit have_async;
    wide.delete();
    flit.delete();
    have_mesh = 0;
    have_async = 0;
    for (int node = 0; node < Nodes; node++) begin
      if (Cfg.TgtWidth[node] == EpWidth512) wide.push_back(node);
      if ((8 << Cfg.TgtWidth[node]) == Cfg.FlitWidth / 8) begin
        if (Cfg.TgtAsync[node] && !have_async) begin
          flit.push_back(node);
          have_async = 1;
        end
        if (!Cfg.TgtAsync[node] && !have_mesh) begin
          flit.push_back(node);
          have_mesh = 1;
        end
      end
    end
  endfunction

  task automatic run_narrow_wrap();
    /*verilator no_inline_task*/
    int wide[$];
    int flit[$];
    int managers[2][$];
    int sent[2][2];
    gx_txn_t batch[$];
    program_plain_map();
    wrap_targets(wide, flit);
    for (int node = 0; node < Nodes; node++) begin
      if (Cfg.InitWidth[node] <= EpWidth128) managers[Cfg.InitWidth[node]].push_back(node);
    end
    $display("narrow wrap: %0d 512-bit and %0d flit-width targets, %0d 64-bit and %0d 128-bit managers",
             wide.size(), flit.size(), managers[0].size(), managers[1].size());

    // Where a width has two managers, one takes the 512-bit targets and the other the rest
    for (int width = 0; width < 2; width++) begin
      for (int m = 0; m < managers[width].size(); m++) begin
        int node;
        int targets[$];
        node = managers[width][m];
        targets.delete();
        if (managers[width].size() == 1 || m % 2 == 0) foreach (wide[i]) targets.push_back(wide[i]);
        if (managers[width].size() == 1 || m % 2 == 1) foreach (flit[i]) targets.push_back(flit[i]);
        batch.delete();
        for (int size = 3; size <= Cfg.InitWidth[node] + 3; size++) begin
          for (int beats = 2; beats <= 16; beats *= 2) begin
            for (int start = 0; start < beats; start++) begin
              for (int write = 0; write < 2; write++) begin
                for (int modifiable = 0; modifiable < 2; modifiable++) begin
                  foreach (targets[i]) begin
                    batch.push_back(wrap_burst(node, bit'(write), targets[i], size, beats, start,
                                               bit'(modifiable)));
                    sent[size - 3][write]++;
                  end
                end
              end
            end
          end
        end
        batch.shuffle();
        foreach (batch[i]) begin
          if (batch[i].write) write_queue[node].push_back(batch[i]);
          else read_queue[node].push_back(batch[i]);
        end
        ->kick[node];
      end
    end
    wait_idle("narrow wrap");
    $display("narrow wrap: %0d reads and %0d writes of 64-bit beats, %0d reads and %0d writes of 128-bit beats",
             sent[0][0], sent[0][1], sent[1][0], sent[1][1]);
    if (sent[0][0] == 0 || sent[1][0] == 0 || wide.size() == 0 || flit.size() == 0) begin
      fail("narrow wrap: the build lacks a port kind the test needs");
    end

    // The same bursts mixed into random traffic
    program_random_map();
    wrap_pct = 50;
    narrow_pct = 60;
    start_random(txns_per_node);
    wait_idle("narrow wrap, random");
    check_error_log("narrow wrap");
  endtask

  // Saturation of a 64-bit initiator port and a 512-bit target port

  task automatic saturate_settings();
    /*verilator no_inline_task*/
    request_gap_pct = 0;
    w_gap_pct = 0;
    w_lead_pct = 0;
    rready_pct = 100;
    bready_pct = 100;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    latency_min = 1;
    latency_max = 4;
    interleave_pct = 0;
  endtask

  // Full INCR bursts of `bytes` bytes at the port width, modifiable, full strobes
  function automatic gx_txn_t full_burst(int node, bit write, int target, int index, int bytes);
    gx_txn_t txn;
    int z;
    txn = make_burst(node, Nodes, write, mapped_pages[target][node],
                     port_bytes(Cfg.InitWidth[node]), id_map[node][index % 4]);
    txn.burst = BurstIncr;
    txn.size = Cfg.InitWidth[node] + 3;
    z = 1 << txn.size;
    txn.len = bytes / z - 1;
    txn.addr = (mapped_pages[target][node] << 12) + longint'((index * bytes) % 4096);
    txn.cache = 4'b0011;
    txn.lock = 0;
    txn.qos = 0;
    txn.strobe_mode = 0;
    return txn;
  endfunction

  task automatic measure_phase(string name, int sources[$], int target, bit write, int bursts,
                               int bytes);
    /*verilator no_inline_task*/
    clear_counts();
    measuring = 1;
    foreach (sources[i]) begin
      for (int index = 0; index < bursts; index++) begin
        gx_txn_t txn;
        txn = full_burst(sources[i], write, target, index, bytes);
        if (write) write_queue[sources[i]].push_back(txn);
        else read_queue[sources[i]].push_back(txn);
      end
      ->kick[sources[i]];
    end
    wait_idle(name);
    measuring = 0;
    foreach (sources[i]) begin
      if ((write ? init_count[sources[i]].w_beats : init_count[sources[i]].r_beats) == 0) begin
        fail($sformatf("%s: no data beat at initiator %0d", name, sources[i]));
      end
    end
  endtask

  task automatic run_saturation();
    /*verilator no_inline_task*/
    int narrow;
    int wide;
    int sink;
    int sources[$];
    port_count_t count;
    program_plain_map();
    saturate_settings();
    start_monitors();
    narrow = -1;
    wide = -1;
    sink = -1;
    for (int node = Nodes - 1; node >= 0; node--) begin
      if (Cfg.InitWidth[node] == EpWidth64) narrow = node;
      if (Cfg.TgtWidth[node] == EpWidth512) wide = node;
    end
    for (int node = Nodes - 1; node >= 0; node--) begin
      if (node != narrow && (8 << Cfg.TgtWidth[node]) == Cfg.FlitWidth / 8 && !Cfg.TgtAsync[node]) sink = node;
    end
    if (narrow < 0 || wide < 0 || sink < 0) fail("saturation: the build lacks a port kind the test needs");
    $display("saturation: 64-bit initiator %0d (%0s) to target %0d, 512-bit target %0d (%0s)",
             narrow, Cfg.InitAsync[narrow] ? "asynchronous" : "mesh clock", sink, wide,
             Cfg.TgtAsync[wide] ? "asynchronous" : "mesh clock");

    // 64-bit initiator, 128-byte bursts
    sources = '{narrow};
    measure_phase("64-bit writes", sources, sink, 1, 48, 128);
    count = init_count[narrow];
    $display("saturation: 64-bit initiator %0d writes: %.2f flits per request packet (%0d packets), %.2f bytes per port cycle, %.2f GB/s at 384 MHz",
             narrow, per_packet(inj_flits[narrow][1], inj_heads[narrow][1]), inj_heads[narrow][1],
             per_cycle(count.w_bytes, count), per_cycle(count.w_bytes, count) * 0.384);
    measure_phase("64-bit reads", sources, sink, 0, 48, 128);
    count = init_count[narrow];
    $display("saturation: 64-bit initiator %0d reads: %.2f flits per response packet (%0d packets), %.2f bytes per port cycle, %.2f GB/s at 384 MHz",
             narrow, per_packet(ej_flits[narrow][3], ej_heads[narrow][3]), ej_heads[narrow][3],
             per_cycle(count.r_bytes, count), per_cycle(count.r_bytes, count) * 0.384);

    // 512-bit target, 1 KB bursts from every initiator of 256 bits and up
    sources.delete();
    for (int node = 0; node < Nodes; node++) if (Cfg.InitWidth[node] >= EpWidth256) sources.push_back(node);
    measure_phase("512-bit target writes", sources, wide, 1, 16, 1024);
    count = tgt_count[wide];
    $display("saturation: 512-bit target %0d writes from %0d initiators: %.2f flits per request packet (%0d packets), %.2f bytes per port cycle, %.2f GB/s at 384 MHz",
             wide, sources.size(), per_packet(ej_flits[wide][1], ej_heads[wide][1]),
             ej_heads[wide][1], per_cycle(count.w_bytes, count), per_cycle(count.w_bytes, count) * 0.384);
    measure_phase("512-bit target reads", sources, wide, 0, 16, 1024);
    count = tgt_count[wide];
    $display("saturation: 512-bit target %0d reads from %0d initiators: %.2f flits per response packet (%0d packets), %.2f bytes per port cycle, %.2f GB/s at 384 MHz",
             wide, sources.size(), per_packet(inj_flits[wide][3], inj_heads[wide][3]),
             inj_heads[wide][3], per_cycle(count.r_bytes, count), per_cycle(count.r_bytes, count) * 0.384);
  endtask

  // Random traffic with the port clocks spread

  task automatic watch_target_timing(int node);
    /*verilator no_inline_task*/
    bit mid_burst;
    mid_burst = 0;
    forever begin
      @(posedge tgt_clk[node]);
      if (!tgt_rst_n[node] || !rst_n) begin
        mid_burst = 0;
        continue;
      end
      spread_cycles[node]++;
      if (mid_burst && !tgt_req[node].w_valid) spread_bubbles[node]++;
      if (tgt_req[node].w_valid && tgt_rsp[node].w_ready) mid_burst = !tgt_req[node].w.last;
      if (!tgt_req[node].r_ready || !tgt_req[node].b_ready) spread_ready_low[node]++;
    end
  endtask

  task automatic run_clock_spread();
    report_port_clocks();
    for (int node = 0; node < Nodes; node++) begin
      spread_cycles[node] = 0;
      spread_bubbles[node] = 0;
      spread_ready_low[node] = 0;
    end
    fork
      begin
        for (int node = 0; node < Nodes; node++) begin
          fork
            automatic int n = node;
            if (Cfg.TgtAsync[n]) watch_target_timing(n);
          join_none
        end
      end
    join
    set_error_windows(10);
    wrap_pct = 30;
    for (int round = 0; round < rounds; round++) begin
      program_random_map();
      randomize_anchoring();
      start_random(txns_per_node);
      wait_idle($sformatf("clock spread round %0d", round));
      check_error_log($sformatf("clock spread round %0d", round));
    end
    for (int node = 0; node < Nodes; node++) begin
      if (!Cfg.TgtAsync[node]) continue;
      $display("clock spread: target %0d at %.2f x mesh: %0d port cycles, %0d W bubbles inside bursts, %0d cycles with RREADY or BREADY low",
               node, real'(MeshPeriodPs) / tgt_period_ps(node), spread_cycles[node],
               spread_bubbles[node], spread_ready_low[node]);
    end
  endtask

  // Review case S3 at the initiator: W driven ahead of AW across a mesh reset

  task automatic run_s3_mesh_reset();
    /*verilator no_inline_task*/
    int ahead;
    int total_ahead;
    program_plain_map();
    w_lead_pct = 100;
    w_lead_max = 40;
    request_gap_pct = 10;
    total_ahead = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int node = 0; node < Nodes; node++) begin
        random_reads[node] = txns_per_node / 4;
        random_writes[node] = txns_per_node;
      end
      repeat ($urandom_range(600, 200)) @(posedge clk);

      // Down while W leads AW at some ports, released after a few cycles
      ahead = 0;
      for (int wait_cycles = 0; wait_cycles < 2000 && ahead < 2; wait_cycles++) begin
        @(posedge clk);
        ahead = 0;
        for (int node = 0; node < Nodes; node++) ahead += init_req[node].w_valid && !init_req[node].aw_valid;
      end
      #($urandom_range(2599) / 1000.0);
      $display("S3: mesh reset at mesh cycle %0d with W ahead of AW at %0d ports", mesh_cycle, ahead);
      total_ahead += ahead;
      rst_n = 1'b0;
      mesh_resets++;
      gx_model_mesh_reset(1, now_ps());
      for (int node = 0; node < Nodes; node++) begin
        random_reads[node] = 0;
        random_writes[node] = 0;
      end
      repeat ($urandom_range(20, 3)) @(posedge clk);
      @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      gx_model_mesh_reset(0, now_ps());

      // More writes led by their W beats, once the region table is back
      repeat (8) @(posedge clk);
      program_plain_map();
      for (int node = 0; node < Nodes; node++) random_writes[node] = txns_per_node / 2;
      wait_idle($sformatf("S3 round %0d", round));
      check_error_log($sformatf("S3 round %0d", round));
    end
    $display("S3: %0d ports had W ahead of AW at the %0d mesh resets", total_ahead, rounds);
    if (total_ahead == 0) fail("S3: no mesh reset met a W beat ahead of its AW");
  endtask

  // Bulk reads from every initiator into one target whose subordinate answers after 100 cycles

  longint r_beat_cycles[$];
  longint port_cycles;
  longint rvalid_low;
  longint rready_low;
  longint reads_at_port;
  longint reads_at_port_sum;

  // R beats, and the reads between AR and RLAST at the port in each cycle
  task automatic record_r_beats(int node);
    /*verilator no_inline_task*/
    longint cycle;
    cycle = 0;
    port_cycles = 0;
    rvalid_low = 0;
    rready_low = 0;
    reads_at_port = 0;
    reads_at_port_sum = 0;
    forever begin
      @(posedge tgt_clk[node]);
      cycle++;
      if (!tgt_rst_n[node]) continue;
      if (tgt_req[node].ar_valid && tgt_rsp[node].ar_ready) reads_at_port++;
      if (tgt_rsp[node].r_valid && tgt_req[node].r_ready && tgt_rsp[node].r.last) reads_at_port--;
      if (!measuring) continue;
      if (r_beat_cycles.size() == 0 && !(tgt_rsp[node].r_valid && tgt_req[node].r_ready)) continue;
      port_cycles++;
      reads_at_port_sum += reads_at_port;
      if (!tgt_rsp[node].r_valid) rvalid_low++;
      else if (!tgt_req[node].r_ready) rready_low++;
      if (tgt_rsp[node].r_valid && tgt_req[node].r_ready) r_beat_cycles.push_back(cycle);
    end
  endtask

  task automatic run_read_latency();
    int target;
    int latency;
    int sources[$];
    port_count_t count;
    longint window;
    if (!$value$plusargs("latency=%d", latency)) latency = 100;
    program_plain_map();
    saturate_settings();
    latency_min = latency;
    latency_max = latency;
    start_monitors();
    target = -1;
    for (int node = Nodes - 1; node >= 0; node--) begin
      if ((8 << Cfg.TgtWidth[node]) == Cfg.FlitWidth / 8 && !Cfg.TgtAsync[node]) target = node;
    end
    for (int node = 0; node < Nodes; node++) sources.push_back(node);
    r_beat_cycles.delete();
    fork
      begin
        fork
          record_r_beats(target);
        join_none
      end
    join
    clear_counts();
    measuring = 1;
    foreach (sources[i]) begin
      int node;
      node = sources[i];
      for (int index = 0; index < txns_per_node; index++) begin
        gx_txn_t txn;
        int z;
        txn = full_burst(node, 0, target, index, 16 * Cfg.FlitWidth / 8);
        // Narrow managers read 16 beats, one flit each
        z = 1 << txn.size;
        if (z < Cfg.FlitWidth / 8) begin
          txn.len = 15;
          txn.addr = (mapped_pages[target][node] << 12) + longint'((index * 16 * z) % 4096);
        end
        read_queue[node].push_back(txn);
      end
      ->kick[node];
    end
    wait_idle("read latency");
    measuring = 0;
    count = tgt_count[target];
    window = count.last - count.first + 1;
    $display("read latency: target %0d, subordinate latency %0d cycles, %0d R beats in %0d port cycles: %.3f R beats per port cycle, %.2f flits per response packet",
             target, latency, count.r_beats, window, real'(count.r_beats) / window,
             per_packet(inj_flits[target][3], inj_heads[target][3]));
    if (count.r_beats < 16 * Nodes || r_beat_cycles.size() != count.r_beats) begin
      fail($sformatf("read latency: %0d R beats counted, %0d recorded", count.r_beats,
                     r_beat_cycles.size()));
    end

    // Steady state: the middle 80% of the beats, away from the start and the drain
    begin
      int low;
      int high;
      low = r_beat_cycles.size() / 10;
      high = r_beat_cycles.size() - 1 - r_beat_cycles.size() / 10;
      $display("read latency: target %0d, subordinate latency %0d cycles, steady state %.3f R beats per port cycle (beats %0d to %0d)",
               target, latency, real'(high - low) / (r_beat_cycles[high] - r_beat_cycles[low]), low,
               high);
      $display("read latency: from the first R beat, RVALID low in %.1f%% and RREADY low in %.1f%% of %0d port cycles, %.1f reads between AR and RLAST on average",
               100.0 * rvalid_low / port_cycles, 100.0 * rready_low / port_cycles, port_cycles,
               real'(reads_at_port_sum) / port_cycles);
    end
  endtask

  // Random traffic that fills the reorder buffers and the return-ID tables

  function automatic string fill_list(int side, int write);
    string text;
    text = "";
    for (int node = 0; node < Nodes; node++) text = {text, $sformatf(" %0d", (id_fills[node][side][write] + 1) / 2)};
    return text;
  endfunction

  task automatic run_random_fill();
    /*verilator no_inline_task*/
    string text;
    int value;
    int wanted;
    int least;
    if ($value$plusargs("max_out=%d", value)) begin
      max_reads_out = value;
      max_writes_out = value;
    end
    if ($value$plusargs("id_pool=%d", value)) id_pool = value;
    if ($value$plusargs("long_pct=%d", value)) long_pct = value;
    if (!$value$plusargs("min_fills=%d", wanted)) wanted = 0;
    start_monitors();
    run_random();

    text = "";
    least = 1 << 30;
    for (int node = 0; node < Nodes; node++) begin
      int fills;
      fills = (rob_fills[node] + 1) / 2;
      text = {text, $sformatf(" %0d", fills)};
      if (fills < least) least = fills;
    end
    $display("random fill: times per initiator that reads accepted and not yet returned reached %0d network beats:%s",
             Cfg.RobSlots, text);
    $display("random fill: times per initiator that %0d read IDs were in flight:%s", Cfg.NumIds,
             fill_list(0, 0));
    $display("random fill: times per initiator that %0d write IDs were in flight:%s", Cfg.NumIds,
             fill_list(0, 1));
    $display("random fill: times per target port that %0d bulk read IDs were in flight:%s",
             Cfg.RetIdShare, fill_list(1, 0));
    $display("random fill: times per target port that %0d bulk write IDs were in flight:%s",
             Cfg.RetIdShare, fill_list(1, 1));
    if (least < wanted) begin
      fail($sformatf("random fill: an initiator's reorder buffer filled %0d times, fewer than %0d", least,
                     wanted));
    end
  endtask

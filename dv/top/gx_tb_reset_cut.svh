  // Port resets that fall in the time step of a rising edge of the port clock with a handshake in
  // progress

  localparam int CutSearchCycles = 20000;
  localparam int CutPagesKept = 8;

  longint cut_pages[Nodes][$];
  int     cut_serial[Nodes];
  int     cut_tags;

  // The upper eight pages of every target carry only the requests of the initiator under test,
  // each at an address of its own, so that a cut request is recognized at whichever target it
  // might reach
  function automatic void keep_cut_pages();
    for (int target = 0; target < Nodes; target++) begin
      cut_pages[target].delete();
      while (mapped_pages[target].size() > CutPagesKept) begin
        cut_pages[target].push_front(mapped_pages[target].pop_back());
      end
      cut_serial[target] = 0;
    end
  endfunction

  // Aligned 16-beat INCR bursts at the port width with every strobe set
  function automatic gx_txn_t cut_request(int source, int target, bit write);
    gx_txn_t txn;
    int port;
    int per_page;
    int serial;
    port = port_bytes(Cfg.InitWidth[source]);
    per_page = (4096 - 16 * port) / port + 1;
    serial = cut_serial[target]++;
    if (serial >= per_page * cut_pages[target].size()) begin
      fail($sformatf("target %0d: no address left for a request of initiator %0d", target, source));
    end
    txn = make_burst(source, Nodes, write, cut_pages[target][serial / per_page], port, pick_id(source));
    txn.burst = BurstIncr;
    txn.size = $clog2(port);
    txn.len = 15;
    txn.addr = (txn.addr & ~longint'('hFFF)) + longint'(serial % per_page * port);
    txn.lock = 0;
    txn.strobe_mode = 0;
    txn.tag = 400000 + cut_tags;
    cut_tags++;
    return txn;
  endfunction

  // One channel at a time, so that no other request is handshaken at the edge of the reset
  function automatic void feed_cut_port(int node, int target, bit write);
    if (!write && read_queue[node].size() < 2) read_queue[node].push_back(cut_request(node, target, 0));
    if (write && write_queue[node].size() < 2) write_queue[node].push_back(cut_request(node, target, 1));
  endfunction

  // A beat inside the burst that completes a flit-width beat of a narrow port, since the beats
  // before it in that flit stay on the port side until it arrives
  function automatic int cut_mid_beat(int node);
    int ratio;
    int beats[$];
    ratio = Cfg.FlitWidth / 8 / port_bytes(Cfg.InitWidth[node]);
    if (ratio < 1) ratio = 1;
    for (int beat = 1; beat < 15; beat++) if ((beat + 1) % ratio == 0) beats.push_back(beat);
    return beats[$urandom_range(beats.size() - 1)];
  endfunction

  function automatic int cut_count(string kind);
    case (kind)
      "init_ar": return cut_ar;
      "init_aw": return cut_aw;
      "init_w_mid", "init_w_last": return cut_w;
      "tgt_b", "async_b": return cut_b;
      default: return cut_r;
    endcase
  endfunction

  // An AR, an AW or a W beat handshaken at a mesh-clock initiator at the rising edge of clk at
  // which init_rst_n falls
  task automatic cut_initiator(int node, string kind);
    /*verilator no_inline_task*/
    int target;
    int cycles;
    int beat;
    int mid_beat;
    int previous;
    bit found;
    bit ar_taken;
    bit aw_taken;
    bit w_taken;
    target = (node + 1) % Nodes;
    mid_beat = cut_mid_beat(node);

    // Only requests of the cut pages at this port from here on, so the W beats are counted
    // from the first one of a burst
    random_reads[node] = 0;
    random_writes[node] = 0;
    while (!manager_idle[node]) @(posedge clk);
    request_gap_pct = 0;
    w_gap_pct = 0;
    beat = 0;
    for (cycles = 0; cycles < CutSearchCycles; cycles++) begin
      @(negedge clk);
      ar_taken = init_req[node].ar_valid && init_rsp[node].ar_ready;
      aw_taken = init_req[node].aw_valid && init_rsp[node].aw_ready;
      w_taken = init_req[node].w_valid && init_rsp[node].w_ready;
      case (kind)
        "init_ar": found = ar_taken && !aw_taken && !w_taken;
        "init_aw": found = aw_taken && !ar_taken && !w_taken;
        "init_w_mid": found = w_taken && beat == mid_beat && !ar_taken && !aw_taken;
        default: found = w_taken && beat > 0 && init_req[node].w.last && !ar_taken && !aw_taken;
      endcase
      if (found) break;

      // The AW of the next burst can meet the same beat of every burst, so the beat is drawn
      // again each time an AR or AW handshake meets it
      if (kind == "init_w_mid" && w_taken && beat == mid_beat) mid_beat = cut_mid_beat(node);
      if (w_taken) beat = init_req[node].w.last ? 0 : beat + 1;
      feed_cut_port(node, target, kind != "init_ar");
    end
    if (cycles == CutSearchCycles) fail($sformatf("initiator %0d: no handshake for %s", node, kind));

    // The reset is a nonblocking assignment after the edge, so every register clocked at that
    // edge samples the port as it was before the reset
    previous = cut_count(kind);
    cut_init[node] = 1;
    @(posedge clk);
    init_rst_n[node] <= 1'b0;
    @(negedge init_rst_n[node]);
    if (cut_init[node] || cut_count(kind) != previous + 1) begin
      fail($sformatf("initiator %0d: the manager saw no %s handshake at the edge of its reset", node, kind));
    end
    $display("initiator %0d: init_rst_n falls at mesh edge %0d, cutting%s", node, mesh_cycle, cut_text);
    gx_model_init_reset(node);
    read_queue[node].delete();
    write_queue[node].delete();
    request_gap_pct = 30;
    w_gap_pct = 20;
    repeat ($urandom_range(12, 3)) @(posedge clk);

    // Traffic of this port from the first cycle after the release
    random_reads[node] = txns_per_node / 2;
    random_writes[node] = txns_per_node / 2;
    release_at_edge(node, 0);
  endtask

  // An R beat or a B handshaken at a target at the rising edge of its port clock at which
  // tgt_rst_n falls. R bursts are not interleaved, so the beat count is exact once an RLAST has
  // been seen.
  task automatic cut_target(int target, string kind, int r_place);
    /*verilator no_inline_task*/
    int cycles;
    int beat;
    int previous;
    bit found;
    bit counted;
    bit r_taken;
    bit b_taken;
    bit last;
    interleave_pct = 0;
    beat = 0;
    counted = 0;
    for (cycles = 0; cycles < CutSearchCycles; cycles++) begin
      @(negedge tgt_clk[target]);
      r_taken = tgt_rsp[target].r_valid && tgt_req[target].r_ready;
      b_taken = tgt_rsp[target].b_valid && tgt_req[target].b_ready;
      last = tgt_rsp[target].r.last;
      if (kind == "tgt_b" || kind == "async_b") begin
        found = b_taken && !r_taken;
      end else begin
        case (r_place)
          0: found = r_taken && counted && beat == 0 && !last;
          1: found = r_taken && counted && beat > 0 && !last;
          default: found = r_taken && counted && beat > 0 && last;
        endcase
        found &= !b_taken;
      end
      if (found) break;
      if (r_taken) begin
        beat = last ? 0 : beat + 1;
        counted |= last;
      end
      feed_target(target);
    end
    if (cycles == CutSearchCycles) fail($sformatf("target %0d: no handshake for %s", target, kind));

    previous = cut_count(kind);
    cut_tgt[target] = 1;
    @(posedge tgt_clk[target]);
    tgt_rst_n[target] <= 1'b0;
    @(negedge tgt_rst_n[target]);
    if (cut_tgt[target] || cut_count(kind) != previous + 1) begin
      fail($sformatf("target %0d: the subordinate saw no %s handshake at the edge of its reset", target, kind));
    end
    $display("target %0d: tgt_rst_n falls at a port edge in mesh cycle %0d, cutting%s", target, mesh_cycle,
             cut_text);

    // Bursts that the search queued and no manager has presented yet are dropped, as the model
    // has not seen them. Left in, they all went to this target after its release and made a
    // round of the large build up to 1,700 mesh cycles longer.
    for (int source = 0; source < Nodes; source++) begin
      read_queue[source].delete();
      write_queue[source].delete();
    end
    gx_model_tgt_reset(target, now_ps());
    repeat ($urandom_range(12, 3)) @(posedge tgt_clk[target]);
    interleave_pct = 30;
    release_at_edge(target, 1);
  endtask

  task automatic run_reset_cut();
    /*verilator no_inline_task*/
    string kind;
    bit initiator;
    bit async;
    int ports[$];
    int parts;
    int part;
    int kept;
    if (!$value$plusargs("cut_case=%s", kind)) fail("no +cut_case given");
    initiator = kind.substr(0, 3) == "init";
    async = kind.substr(0, 4) == "async";
    if (!$value$plusargs("cut_parts=%d", parts)) parts = 1;
    if (!$value$plusargs("cut_part=%d", part)) part = 0;
    kept = 0;
    for (int node = 0; node < Nodes; node++) begin
      if (initiator ? !Cfg.InitAsync[node] : Cfg.TgtAsync[node] == async) begin
        if (kept % parts == part) ports.push_back(node);
        kept++;
      end
    end
    if (ports.size() == 0) fail($sformatf("the build has no port for %s", kind));
    reset_noise = 1;

    foreach (ports[i]) begin
      string round;
      round = $sformatf("%s at %s %0d", kind, initiator ? "initiator" : "target", ports[i]);
      program_plain_map();
      keep_cut_pages();
      start_random(txns_per_node);
      repeat (100) @(posedge clk);
      case (kind)
        "init_ar", "init_aw", "init_w_mid", "init_w_last": cut_initiator(ports[i], kind);
        "tgt_r_first": cut_target(ports[i], kind, 0);
        "tgt_r_mid": cut_target(ports[i], kind, 1);
        "tgt_r_last": cut_target(ports[i], kind, 2);
        "async_r": cut_target(ports[i], kind, i % 3);
        "tgt_b", "async_b": cut_target(ports[i], kind, 0);
        default: fail($sformatf("unknown reset cut case '%s'", kind));
      endcase
      wait_idle(round);
      if (cut_w_tag >= 0) begin
        int seen;
        int total;
        seen = gx_model_tgt_wbeats_seen(handle_of_tag[cut_w_tag], total);
        $display("%s: the write of the cut W beat reached its target with %0d of its %0d W beats", round, seen,
                 total);
        cut_w_tag = -1;
      end
      check_error_log(round);
      start_random(txns_per_node / 2);
      wait_idle($sformatf("traffic after %s", round));
    end
    $display("cut at the edge of a port reset: %0d AR, %0d AW, %0d W beats, %0d R beats, %0d B", cut_ar, cut_aw,
             cut_w, cut_r, cut_b);
  endtask

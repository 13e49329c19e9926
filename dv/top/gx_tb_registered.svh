  // Registered ports of the same-clock builds

  int reg_misses;
  int reg_tags;

  // ARs a stalled initiator port may hold after their handshake: two in its input buffer and
  // one in the slot
  localparam int HeldArs = 3;

  // Distinct IDs in flight per direction at one initiator port
  localparam int IdLimit = 16;

  // Reorder buffer slots that bulk reads may hold, RobSlots less the critical share
  localparam int LargeBulkSlots = 96;
  localparam int SmallBulkSlots = 16;

`ifdef GX_COMB_CHECK
  gx_tb_comb_check #(.Cfg(Cfg)) u_comb (.clk(clk));
`endif

  function automatic void reg_miss(string text);
    reg_misses++;
    $display("ERROR %0t ps (mesh cycle %0d): %s", $time, mesh_cycle, text);
  endfunction

  function automatic void reg_quiet_ports();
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
    latency_max = 1;
    interleave_pct = 0;
  endfunction

  // One INCR burst of `beats` beats of min(port, flit) bytes, so one piece of `beats` network beats
  function automatic gx_txn_t reg_txn(int source, int target, bit write, int index, int beats,
                                      int qos);
    gx_txn_t txn;
    int port;
    int size;
    port = port_bytes(Cfg.InitWidth[source]);
    size = $clog2(port < Cfg.FlitWidth / 8 ? port : Cfg.FlitWidth / 8);
    txn = make_burst(source, Nodes, write, mapped_pages[target][(source + index / 4) % 16], port,
                     id_map[source][index % 256]);
    txn.burst = BurstIncr;
    txn.size = size;
    txn.len = beats - 1;
    txn.addr = (txn.addr & ~longint'('hFFF)) + longint'(1024 * (index % 4));
    txn.qos = 4'(qos);
    txn.lock = 0;
    txn.strobe_mode = 0;
    txn.tag = 400000 + reg_tags;
    reg_tags++;
    return txn;
  endfunction

  function automatic bit reg_presented(int tag);
    return handle_of_tag.exists(tag) && gx_model_presented(handle_of_tag[tag]) != 0;
  endfunction

  function automatic int reg_count_presented(int tags[$]);
    int count;
    count = 0;
    foreach (tags[i]) count += reg_presented(tags[i]);
    return count;
  endfunction

  task automatic reg_wait_done(int tags[$], string what, int cycles);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    foreach (tags[i]) begin
      while (!(handle_of_tag.exists(tags[i]) && gx_model_txn_done(handle_of_tag[tags[i]]))) begin
        @(posedge clk);
        waited++;
        if (waited > cycles) begin
          reg_miss($sformatf("%s: request %0d of %0d not done after %0d cycles", what, i + 1,
                             tags.size(), cycles));
          return;
        end
      end
    end
  endtask

  // Combinational paths

  task automatic run_comb();
    /*verilator no_inline_task*/
`ifdef GX_COMB_CHECK
    if (Cfg.InitAsync != '0 || Cfg.TgtAsync != '0) fail("the combinational check needs a same-clock build");
    run_random();
    rounds = 1;
    run_initiator_resets();
    run_target_resets();
    run_mesh_resets();
    wait_idle("combinational check");
    u_comb.report();
    if (u_comb.compared < 2000 || u_comb.mesh_reset_windows == 0 || u_comb.init_reset_windows == 0
        || u_comb.tgt_reset_windows == 0) begin
      fail($sformatf("combinational check: %0d windows compared, %0d, %0d and %0d in mesh, initiator and target reset",
                     u_comb.compared, u_comb.mesh_reset_windows, u_comb.init_reset_windows,
                     u_comb.tgt_reset_windows));
    end
    if (u_comb.skipped * 20 > u_comb.windows) begin
      fail($sformatf("combinational check: %0d of %0d windows skipped", u_comb.skipped, u_comb.windows));
    end
`else
    fail("the combinational checker is not built in (GX_COMB_CHECK)");
`endif
  endtask

  // Zero-load latency, exactly 2H + 5 for a bulk read and for a critical one with tokens

  task automatic zero_exact_pass(int beats, bit critical, output int misses, output int pairs);
    /*verilator no_inline_task*/
    int excess_low;
    int excess_high;
    misses = 0;
    pairs = 0;
    excess_low = 1000;
    excess_high = -1000;
    for (int source = 0; source < Nodes; source++) begin
      for (int target = 0; target < Nodes; target++) begin
        gx_txn_t txn;
        int count;
        int expected;
        int latency;
        txn = reg_txn(source, target, 0, target, beats, critical ? 12 : 0);
        wait_idle("");
        count = ar_present_count[target];
        read_queue[source].push_back(txn);
        while (ar_present_count[target] == count) @(posedge clk);
        latency = int'(ar_present_cycle[target] - ar_handshake_cycle[source]);
        expected = 2 * gx_model_hops(source, target) + 5;
        pairs++;
        if (latency - expected < excess_low) excess_low = latency - expected;
        if (latency - expected > excess_high) excess_high = latency - expected;
        if (latency != expected) begin
          misses++;
          if (misses <= 8) begin
            reg_miss($sformatf("zero-load %s read of %0d beats, node %0d to target %0d over %0d links: ARVALID first sampled %0d cycles after the AR handshake, expected %0d",
                               critical ? "critical" : "bulk", beats, source, target,
                               gx_model_hops(source, target), latency, expected));
          end
        end
      end
    end
    $display("%s: zero-load %s reads of %0d beats over %0d pairs, latency minus the stated figure from %0d to %0d",
             target_name, critical ? "critical" : "bulk", beats, pairs, excess_low, excess_high);
  endtask

  task automatic run_zero_exact();
    /*verilator no_inline_task*/
    int misses;
    int pairs;
    int total;
    if (Cfg.InitAsync != '0 || Cfg.TgtAsync != '0) fail("the zero-load test needs a same-clock build");
    program_plain_map();
    reg_quiet_ports();
    quiet = 1;
    total = 0;
    zero_exact_pass(1, 0, misses, pairs);
    total += misses;
    zero_exact_pass(16, 0, misses, pairs);
    total += misses;
    for (int node = 0; node < Nodes; node++) begin
      apb_write('h300 + 8 * node, 8);
      apb_write('h304 + 8 * node, (18 << 16) | 1024);
    end
    zero_exact_pass(1, 1, misses, pairs);
    total += misses;
    zero_exact_pass(16, 1, misses, pairs);
    total += misses;
    quiet = 0;
    wait_idle("zero-load exact");
    if (total != 0) fail($sformatf("zero-load: %0d pairs off the stated latency", total));
  endtask

  // Target READYs held low while the ejection bypass would fire

  // Targets of every port width the build has, at most four
  function automatic void reg_width_targets(output int targets[$]);
    bit seen[4];
    targets.delete();
    foreach (seen[i]) seen[i] = 0;
    for (int node = 0; node < Nodes; node++) begin
      if (!seen[Cfg.TgtWidth[node]]) begin
        seen[Cfg.TgtWidth[node]] = 1;
        targets.push_back(node);
      end
    end
  endfunction

  // Tags in the order the target presented them, polled once a cycle
  longint reg_seen_cycle[int];

  function automatic void reg_note_order(int tags[$], ref int order[$], ref bit noted[int]);
    foreach (tags[i]) begin
      if (!noted.exists(tags[i]) && reg_presented(tags[i])) begin
        noted[tags[i]] = 1;
        reg_seen_cycle[tags[i]] = mesh_cycle;
        order.push_back(i);
      end
    end
  endfunction

  function automatic string reg_order_text(int order[$]);
    string text;
    text = "";
    foreach (order[i]) text = {text, $sformatf(" %0d", order[i])};
    return text;
  endfunction

  function automatic int reg_position(int order[$], int index);
    foreach (order[i]) if (order[i] == index) return i;
    return -1;
  endfunction

  // Bulk reads of four managers and a critical read wait at a target whose READYs are held. The
  // order across managers is free, so only the order within one manager and ID, the critical
  // read's rank and the count presented while held are checked.
  task automatic hold_target(int target, int first_source);
    /*verilator no_inline_task*/
    int reads[$];
    int read_source[$];
    int read_beats[$];
    logic [7:0] read_id[$];
    int writes[$];
    int all[$];
    int order[$];
    bit noted[int];
    int sources[$];
    int critical;
    int count;
    int latency;
    int expected;
    int first;
    int second;
    int misses_before;
    gx_txn_t txn;

    misses_before = reg_misses;
    for (int i = 0; i < 4; i++) sources.push_back((first_source + i) % Nodes);
    wait_idle("");
    apb_write('h300 + 8 * sources[2], 8);
    apb_write('h304 + 8 * sources[2], (18 << 16) | 1024);
    ready_hold[target] = 1;

    // The first read finds everything empty, so its ARVALID rises on time with ARREADY low
    count = ar_present_count[target];
    txn = reg_txn(sources[0], target, 0, 100, 1, 0);
    reads.push_back(txn.tag);
    read_source.push_back(sources[0]);
    read_beats.push_back(1);
    read_id.push_back(txn.id);
    read_queue[sources[0]].push_back(txn);
    while (ar_present_count[target] == count) @(posedge clk);
    latency = int'(ar_present_cycle[target] - ar_handshake_cycle[sources[0]]);
    expected = 2 * gx_model_hops(sources[0], target) + 5;
    if (latency != expected) begin
      reg_miss($sformatf("held target %0d: first read from node %0d presented %0d cycles after its handshake with ARREADY low, expected %0d",
                         target, sources[0], latency, expected));
    end

    // Bulk reads of the other managers, then a second read of the first two pairs, each with its
    // own address so the model can tell the two reads of a pair apart
    for (int i = 1; i < 6; i++) begin
      int source;
      int beats;
      repeat (40) @(posedge clk);
      source = sources[i % 4];
      beats = i % 2 ? 4 : 1;
      txn = reg_txn(source, target, 0, 100 + i, beats, 0);
      if (i >= 4) txn.id = read_id[i - 4];
      reads.push_back(txn.tag);
      read_source.push_back(source);
      read_beats.push_back(beats);
      read_id.push_back(txn.id);
      read_queue[source].push_back(txn);
    end

    // Writes wait for AWREADY and WREADY
    for (int i = 0; i < 2; i++) begin
      txn = reg_txn(sources[i + 1], target, 1, 110 + i, 4, 0);
      writes.push_back(txn.tag);
      write_queue[sources[i + 1]].push_back(txn);
    end

    // A critical read of a new pair, given time to reach the target
    repeat (60) @(posedge clk);
    txn = reg_txn(sources[2], target, 0, 108, 1, 12);
    critical = reads.size();
    reads.push_back(txn.tag);
    read_source.push_back(sources[2]);
    read_beats.push_back(1);
    read_id.push_back(txn.id);
    read_queue[sources[2]].push_back(txn);
    repeat (150) @(posedge clk);

    // Only the first AR is presented while the READYs are low. The writes share VC 1 with the
    // waiting bulk reads, so they may still be in the network, and at most one AW is presented.
    reg_note_order(reads, order, noted);
    if (reg_count_presented(reads) != 1 || order.size() != 1 || order[0] != 0) begin
      reg_miss($sformatf("held target %0d: %0d reads presented while ARREADY was held low, expected only the first",
                         target, reg_count_presented(reads)));
    end
    if (reg_count_presented(writes) > 1) begin
      reg_miss($sformatf("held target %0d: %0d writes presented while AWREADY was held low, expected at most 1",
                         target, reg_count_presented(writes)));
    end

    // Release, then every read presented once
    ready_hold[target] = 0;
    while (order.size() < reads.size()) begin
      @(posedge clk);
      reg_note_order(reads, order, noted);
      if (mesh_cycle - progress_cycle > 2000) break;
    end
    if (order.size() != reads.size()) begin
      reg_miss($sformatf("held target %0d: %0d of %0d reads presented after the release",
                         target, order.size(), reads.size()));
    end

    // The waiting critical read goes next, behind the bulk read that was presented
    if (reg_position(order, critical) != 1) begin
      reg_miss($sformatf("held target %0d: the waiting critical read presented at place %0d of the order%s, expected 1",
                         target, reg_position(order, critical), reg_order_text(order)));
    end

    // Two reads of one manager and ID keep their order
    for (int pair = 0; pair < 2; pair++) begin
      first = reg_position(order, pair);
      second = reg_position(order, pair + 4);
      if (first < 0 || second < 0 || second < first) begin
        reg_miss($sformatf("held target %0d: reads %0d and %0d of node %0d with ID 0x%02x presented at places %0d and %0d, expected in the order sent",
                           target, pair, pair + 4, read_source[pair], read_id[pair], first, second));
      end
    end
    if (reg_misses != misses_before) begin
      foreach (reads[k]) begin
        $display("  read %0d from node %0d, ID 0x%02x, %0d beats: seen at the target at mesh cycle %0d",
                 k, read_source[k], read_id[k], read_beats[k],
                 reg_seen_cycle.exists(reads[k]) ? reg_seen_cycle[reads[k]] : -1);
      end
    end

    all = reads;
    foreach (writes[i]) all.push_back(writes[i]);
    reg_wait_done(all, $sformatf("held target %0d", target), 4000);
    apb_write('h304 + 8 * sources[2], 18 << 16);
    $display("held target %0d: %0d reads and %0d writes held behind low READYs, reads presented in the order%s",
             target, reads.size(), writes.size(), reg_order_text(order));
  endtask

  // A full return-ID table: a read of a new pair waits on its VC until an entry is freed
  task automatic lookup_fails(int target);
    /*verilator no_inline_task*/
    int filled[$];
    int held[$];
    int all[$];
    gx_txn_t txn;
    wait_idle("");
    response_hold[target] = 1;
    for (int pair = 0; pair < Cfg.RetIdShare; pair++) begin
      txn = reg_txn(pair % Nodes, target, 0, 120 + pair / Nodes, 1, 0);
      filled.push_back(txn.tag);
      read_queue[pair % Nodes].push_back(txn);
    end
    repeat (300) @(posedge clk);
    if (reg_count_presented(filled) != filled.size()) begin
      reg_miss($sformatf("lookup target %0d: %0d of %0d pairs presented with the table filling",
                         target, reg_count_presented(filled), filled.size()));
    end
    txn = reg_txn(Cfg.RetIdShare % Nodes, target, 0, 120 + Cfg.RetIdShare / Nodes + 1, 1, 0);
    held.push_back(txn.tag);
    read_queue[Cfg.RetIdShare % Nodes].push_back(txn);
    repeat (300) @(posedge clk);
    if (reg_count_presented(held) != 0) reg_miss($sformatf("lookup target %0d: a new pair was presented with the return-ID table full",
                                                          target));
    response_hold[target] = 0;
    all = filled;
    all.push_back(held[0]);
    reg_wait_done(all, $sformatf("lookup target %0d", target), 4000);
  endtask

  // Response staging full: bulk reads of 16 beats hold 16 slots each from their AR on, so at
  // most (RespStageSlots - 16) / 16 are presented while the subordinate answers none
  task automatic staging_full(int target);
    /*verilator no_inline_task*/
    int reads[$];
    int limit;
    int sources[$];
    gx_txn_t txn;
    wait_idle("");
    limit = (Cfg.RespStageSlots - 16) / 16;
    for (int node = 0; node < Nodes; node++) begin
      if (port_bytes(Cfg.InitWidth[node]) >= Cfg.FlitWidth / 8) sources.push_back(node);
    end
    response_hold[target] = 1;
    for (int i = 0; i < limit + 2; i++) begin
      int source;
      int pair;
      source = sources[i % sources.size()];
      pair = i / sources.size();
      if (pair >= Cfg.RetIdShare / Nodes) pair = 0;
      txn = reg_txn(source, target, 0, 130 + pair, 16, 0);
      reads.push_back(txn.tag);
      read_queue[source].push_back(txn);
    end
    repeat (600) @(posedge clk);
    if (reg_count_presented(reads) != limit) begin
      reg_miss($sformatf("staging target %0d: %0d of %0d 16-beat reads presented with no response taken, expected %0d",
                         target, reg_count_presented(reads), reads.size(), limit));
    end
    response_hold[target] = 0;
    reg_wait_done(reads, $sformatf("staging target %0d", target), 8000);
  endtask

  task automatic run_bypass_hold();
    /*verilator no_inline_task*/
    int targets[$];
    if (Cfg.InitAsync != '0 || Cfg.TgtAsync != '0) fail("the bypass test needs a same-clock build");
    program_plain_map();
    reg_quiet_ports();
    reg_misses = 0;
    reg_width_targets(targets);
    foreach (targets[i]) begin
      hold_target(targets[i], (targets[i] + 1 + i) % Nodes);
      lookup_fails(targets[i]);
      staging_full(targets[i]);
    end
    wait_idle("bypass");
    $display("%s: %0d checks missed over %0d targets", target_name, reg_misses, targets.size());
    if (reg_misses != 0) fail($sformatf("%0d bypass checks missed", reg_misses));
  endtask

  // Back-to-back requests into a full reorder buffer and a full ID table

  // R places between the reorder buffer and the port: the two-entry output register, and at a
  // port of another width also the two-entry R flit register, the lookup stage and the unpacking
  // register. IDs whose last beat sits in one of them have left flight.
  function automatic int reg_r_places(int node);
    if (port_bytes(Cfg.InitWidth[node]) == Cfg.FlitWidth / 8) return 2;
    return 2 + 2 + 1 + 1;
  endfunction

  // ARs offered one per cycle with RREADY held, more than the port can take, so that it stalls
  // with an AR waiting on ARVALID; returns the handshakes and presentations after the stall
  task automatic b2b_fill(int source, int count, int beats, int qos, int first_index,
                          string what, output int taken, output int presented, output int row);
    /*verilator no_inline_task*/
    int tags[$];
    int first;
    int quiet_cycles;
    int last_size;
    gx_txn_t txn;
    wait_idle("");
    rready_hold[source] = 1;
    first = ar_accept_cycles[source].size();
    for (int i = 0; i < count; i++) begin
      txn = reg_txn(source, (source + 1 + i) % Nodes, 0, first_index + i, beats, qos);
      tags.push_back(txn.tag);
      read_queue[source].push_back(txn);
    end
    quiet_cycles = 0;
    last_size = first;
    while (quiet_cycles < 400) begin
      @(posedge clk);
      quiet_cycles = ar_accept_cycles[source].size() == last_size ? quiet_cycles + 1 : 0;
      last_size = ar_accept_cycles[source].size();
    end
    taken = ar_accept_cycles[source].size() - first;
    presented = reg_count_presented(tags);
    row = 1;
    while (row < taken && ar_accept_cycles[source][first + row] == ar_accept_cycles[source][first] + row) row++;
    $display("%s: node %0d took %0d of %0d ARs (the first %0d in consecutive cycles), %0d reached their targets, %0d held in the port",
             what, source, taken, count, row, presented, taken - presented);

    // A full buffer and slot hold ARREADY low, and nothing else waits inside
    if (taken >= count) begin
      reg_miss($sformatf("%s: node %0d took all %0d ARs with RREADY held, so the test never filled the port",
                         what, source, count));
    end
    if (init_req[source].ar_valid !== 1'b1 || init_rsp[source].ar_ready !== 1'b0) begin
      reg_miss($sformatf("%s: node %0d stalled with ARVALID %b ARREADY %b and %0d ARs not yet taken, expected ARREADY low",
                         what, source, init_req[source].ar_valid, init_rsp[source].ar_ready,
                         count - taken));
    end
    if (row < 2) reg_miss($sformatf("%s: node %0d took no two ARs in consecutive cycles", what, source));
    if (taken - presented != HeldArs) begin
      reg_miss($sformatf("%s: node %0d holds %0d handshaken ARs inside with ARREADY low, expected the %0d of its input buffer and slot",
                         what, source, taken - presented, HeldArs));
    end

    rready_hold[source] = 0;
    reg_wait_done(tags, what, 6000);
  endtask

  task automatic run_b2b_full();
    /*verilator no_inline_task*/
    int wide[$];
    int taken;
    int presented;
    int row;
    int share;
    int places;
    int count;
    if (Cfg.InitAsync != '0 || Cfg.TgtAsync != '0) fail("the fill test needs a same-clock build");
    program_plain_map();
    reg_quiet_ports();
    reg_misses = 0;
    gx_model_check_id_limit(1);
    for (int node = 0; node < Nodes; node++) begin
      if (port_bytes(Cfg.InitWidth[node]) >= Cfg.FlitWidth / 8) wide.push_back(node);
    end
    share = Nodes > 4 ? LargeBulkSlots : SmallBulkSlots;
    foreach (wide[i]) begin
      int source;
      source = wide[i];
      if (i >= 3) break;

      // 16-beat bulk reads: a new one needs 16 free slots of the bulk share
      b2b_fill(source, 12, 16, 0, 0, "full reorder buffer", taken, presented, row);
      if (presented != share / 16) begin
        reg_miss($sformatf("full reorder buffer: node %0d presented %0d 16-beat bulk reads with RREADY held, expected %0d for a bulk share of %0d slots",
                           source, presented, share / 16, share));
      end

      // One-beat reads of distinct IDs: 16 IDs in flight, plus those whose last beat has left
      // the reorder buffer for the R places in front of the held port. The small build's bulk
      // share holds one read, so there they are critical at full rate.
      places = reg_r_places(source);
      count = IdLimit + places + HeldArs + 2;
      if (share < 32) begin
        apb_write('h300 + 8 * source, 8);
        apb_write('h304 + 8 * source, (18 << 16) | 1024);
      end
      b2b_fill(source, count, 1, share < 32 ? 12 : 0, 32, "full ID table", taken,
               presented, row);
      if (presented < IdLimit || presented > IdLimit + places) begin
        reg_miss($sformatf("full ID table: node %0d presented %0d one-beat reads of %0d IDs with RREADY held, expected %0d to %0d",
                           source, presented, count, IdLimit, IdLimit + places));
      end
      apb_write('h304 + 8 * source, 18 << 16);
    end
    gx_model_check_id_limit(0);
    wait_idle("back to back");
    $display("%s: %0d checks missed", target_name, reg_misses);
    if (reg_misses != 0) fail($sformatf("%0d fill checks missed", reg_misses));
  endtask

  // Resets with requests held in the port registers, then an access in the first cycle after

  // Wait until the initiator holds an AR against ARREADY low and is inside a W burst
  task automatic held_at_initiator(int node, int cycles, output bit ar_held, output bit w_mid);
    /*verilator no_inline_task*/
    bit in_burst;
    in_burst = 0;
    ar_held = 0;
    w_mid = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (init_req[node].w_valid && init_rsp[node].w_ready) in_burst = !init_req[node].w.last;
      ar_held = init_req[node].ar_valid && !init_rsp[node].ar_ready;
      w_mid = in_burst;
      if (ar_held && w_mid) break;
    end
  endtask

  task automatic queue_backlog(int node, int target, int index);
    /*verilator no_inline_task*/
    for (int i = 0; i < 6; i++) begin
      gx_txn_t txn;
      txn = reg_txn(node, target, 0, index + i, 16, 0);
      txn.tag = -1;
      read_queue[node].push_back(txn);
      txn = reg_txn(node, target, 1, index + 8 + i, 16, 0);
      txn.tag = -1;
      write_queue[node].push_back(txn);
    end
  endtask

  task automatic reset_held_initiator(int node);
    /*verilator no_inline_task*/
    bit ar_held;
    bit w_mid;
    int target;
    int first[$];
    gx_txn_t txn;
    target = (node + 1) % Nodes;
    wait_idle("");
    w_ready_pct = 60;
    rready_hold[node] = 1;
    ready_hold[target] = 1;
    queue_backlog(node, target, 140);
    held_at_initiator(node, 3000, ar_held, w_mid);
    $display("initiator %0d reset with an AR held %0b, inside a W burst %0b, %0d transactions outstanding",
             node, ar_held, w_mid, gx_model_outstanding(node));
    if (!ar_held) reg_miss($sformatf("initiator %0d: no AR held against ARREADY low before the reset", node));
    #0.3;
    init_rst_n[node] = 1'b0;
    gx_model_init_reset(node, now_ps());
    read_queue[node].delete();
    write_queue[node].delete();
    repeat (6) @(posedge clk);
    ready_hold[target] = 0;
    rready_hold[node] = 0;
    w_ready_pct = 100;

    // Read presented in the first cycle after the release
    txn = reg_txn(node, target, 0, 160, 4, 0);
    read_queue[node].push_back(txn);
    release_at_edge(node, 0);
    first.push_back(txn.tag);
    reg_wait_done(first, $sformatf("initiator %0d first access", node), 6000);
    wait_idle($sformatf("initiator %0d reset", node));
  endtask

  task automatic reset_held_target(int target);
    /*verilator no_inline_task*/
    bit in_burst;
    bit w_mid;
    int source;
    int first[$];
    gx_txn_t txn;
    source = (target + 1) % Nodes;
    wait_idle("");
    w_ready_pct = 50;
    queue_backlog(source, target, 170);
    queue_backlog((source + 1) % Nodes, target, 190);

    // Hold the port inside a W burst, then let an AR reach its output register. Write heads wait
    // on VC 1 behind the full write staging, so the reads are critical and come on VC 0.
    in_burst = 0;
    repeat (3000) begin
      @(posedge clk);
      if (tgt_req[target].w_valid && tgt_rsp[target].w_ready) in_burst = !tgt_req[target].w.last;
      if (in_burst) break;
    end
    w_mid = in_burst;
    ready_hold[target] = 1;
    for (int i = 2; i < 4; i++) begin
      apb_write('h300 + 8 * ((source + i) % Nodes), 8);
      apb_write('h304 + 8 * ((source + i) % Nodes), (18 << 16) | 1024);
      txn = reg_txn((source + i) % Nodes, target, 0, 180, 1, 12);
      txn.tag = -1;
      read_queue[(source + i) % Nodes].push_back(txn);
    end
    repeat (200) begin
      @(posedge clk);
      if (tgt_req[target].ar_valid) break;
    end
    repeat (4) @(posedge clk);
    $display("target %0d reset inside a W burst %0b with ARVALID %0b AWVALID %0b WVALID %0b, %0d requests owed",
             target, w_mid, tgt_req[target].ar_valid, tgt_req[target].aw_valid,
             tgt_req[target].w_valid, gx_model_owed(target));
    if (!w_mid || !tgt_req[target].ar_valid) begin
      reg_miss($sformatf("target %0d: not inside a W burst with an AR waiting before the reset", target));
    end
    #0.3;
    tgt_rst_n[target] = 1'b0;
    gx_model_tgt_reset(target, now_ps());
    repeat (6) @(posedge clk);
    ready_hold[target] = 0;
    w_ready_pct = 100;
    for (int i = 2; i < 4; i++) apb_write('h304 + 8 * ((source + i) % Nodes), 18 << 16);

    // Access from another node at the release
    txn = reg_txn(source, target, 0, 200, 4, 0);
    release_at_edge(target, 1);
    read_queue[source].push_front(txn);
    ->kick[source];
    first.push_back(txn.tag);
    reg_wait_done(first, $sformatf("target %0d first access", target), 6000);
    wait_idle($sformatf("target %0d reset", target));
  endtask

  // No AR or AW can be taken once the ports have seen the mesh reset, nor in the first two edges
  // after its release
  function automatic void reg_no_request_ready(string when);
    for (int n = 0; n < Nodes; n++) begin
      if (init_rsp[n].ar_ready !== 1'b0 || init_rsp[n].aw_ready !== 1'b0) begin
        reg_miss($sformatf("initiator %0d: ARREADY %b AWREADY %b %s", n, init_rsp[n].ar_ready,
                           init_rsp[n].aw_ready, when));
      end
    end
  endfunction

  function automatic void reg_apb_setup();
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 12'h000;
    apb_pstrb = '0;
  endfunction

  task automatic reset_held_mesh(int node, int apb_offset);
    /*verilator no_inline_task*/
    bit ar_held;
    bit w_mid;
    int cleared;
    int target;
    int data;
    int expected;
    int mask;
    int waits;
    int first[$];
    gx_txn_t txn;
    target = (node + 1) % Nodes;
    wait_idle("");
    w_ready_pct = 60;
    rready_hold[node] = 1;
    ready_hold[target] = 1;
    queue_backlog(node, target, 210);
    held_at_initiator(node, 3000, ar_held, w_mid);
    $display("mesh reset with initiator %0d holding an AR %0b, inside a W burst %0b, APB setup phase %0d cycles from the release",
             node, ar_held, w_mid, apb_offset);
    if (!ar_held) reg_miss($sformatf("mesh reset: initiator %0d held no AR against ARREADY low", node));
    #0.3;
    rst_n = 1'b0;
    mesh_resets++;
    gx_model_mesh_reset(1, now_ps());
    read_queue[node].delete();
    write_queue[node].delete();

    // A port sees the mesh reset through a synchronizer, so it can still take a request at the
    // first three edges after the mesh logic is cleared
    cleared = -1;
    for (int edge_count = 1; edge_count <= 6; edge_count++) begin
      @(posedge clk);
`ifdef GX_NO_PROBES
      // Without probes, the latest edge at which the mesh logic may be cleared
      if (edge_count == 3) cleared = 3;
`else
      if (cleared < 0 && !dut.mesh_rst_n) cleared = edge_count - 1;
`endif
      if (cleared >= 0 && edge_count > cleared + 3) reg_no_request_ready("in mesh reset");
    end
    if (cleared < 0) reg_miss("mesh reset: the mesh logic was not cleared within six edges");
    ready_hold[target] = 0;
    rready_hold[node] = 0;
    w_ready_pct = 100;

    // AXI in the first cycle after the release, and an APB setup phase in the last cycle of the
    // reset or in the first or second cycle after it. The region table is back to reset, so the
    // read returns DECERR.
    txn = reg_txn(node, target, 0, 230, 4, 0);
    apb_after_reset = 1;
    @(posedge clk);
    reg_no_request_ready("in mesh reset");
    if (apb_offset < 0) reg_apb_setup();
    @(posedge clk);
    reg_no_request_ready("in mesh reset");
    if (apb_offset < 0) apb_penable <= 1'b1;
    #0.1;
    rst_n = 1'b1;
    gx_model_mesh_reset(0, now_ps());
    read_queue[node].push_front(txn);
    ->kick[node];
    if (apb_offset == 0) reg_apb_setup();
    for (int edge_count = 1; edge_count <= 2; edge_count++) begin
      @(posedge clk);
      reg_no_request_ready($sformatf("at edge %0d after the mesh reset", edge_count));
      if (apb_offset == edge_count - 1) apb_penable <= 1'b1;
      if (apb_offset == edge_count) begin
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'b0;
        apb_paddr <= 12'h000;
        apb_pstrb <= '0;
      end
    end
    if (apb_offset == 2) begin
      @(posedge clk);
      apb_penable <= 1'b1;
    end
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 64) fail("APB access after the mesh reset never completes");
    end while (!(apb_penable && apb_pready));
    data = apb_prdata;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_after_reset = 0;
    void'(gx_model_apb_read('h000, expected, mask));
    $display("APB read with its setup phase %0d cycles from the mesh reset release: %0d cycles of access phase, read 0x%08x",
             apb_offset, waits, data);
    if (data != expected) reg_miss($sformatf("BUILD_ID after the mesh reset reads 0x%0x, expected 0x%0x", data, expected));
    first.push_back(txn.tag);
    reg_wait_done(first, "mesh reset first access", 6000);
    wait_idle("mesh reset");
    program_plain_map();
  endtask

  task automatic run_reset_held();
    /*verilator no_inline_task*/
    if (Cfg.InitAsync != '0 || Cfg.TgtAsync != '0) fail("the reset test needs a same-clock build");
    program_plain_map();
    reg_quiet_ports();
    reg_misses = 0;
    for (int round = 0; round < rounds; round++) begin
      int node;
      node = $urandom_range(Nodes - 1);
      reset_held_initiator(node);
      reset_held_target((node + 2) % Nodes);
      reset_held_mesh((node + 3) % Nodes, round % 3 - 1);
    end
    wait_idle("held resets");
    check_error_log("held resets");
    $display("%s: %0d checks missed", target_name, reg_misses);
    if (reg_misses != 0) fail($sformatf("%0d reset checks missed", reg_misses));
  endtask

  // Write responses of different IDs ranked in the reorder buffer

  // B places ahead of the reorder buffer's selection at a held port: the port's two-entry B
  // output register, the buffer's two-entry output queue and its select register
  localparam int BPlacesAhead = 2 + 2 + 1;

  function automatic bit reg_targets_answered(int tags[$]);
    if (reg_count_presented(tags) != tags.size()) return 0;
    for (int node = 0; node < Nodes; node++) begin
      if (gx_model_owed(node) != 0 || !subordinate_idle[node]) return 0;
    end
    return 1;
  endfunction

  // Wait until every write has its BRESP at its target, then long enough for the response
  // packets to reach the reorder buffer
  task automatic reg_wait_answered(int tags[$], string what);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (!reg_targets_answered(tags)) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) begin
        reg_miss($sformatf("%s: %0d writes not answered at their targets after %0d cycles", what,
                           tags.size(), waited));
        return;
      end
    end
    repeat (200) @(posedge clk);
  endtask

  // Bulk writes answered first and critical writes after them, all with BREADY held, so that
  // the critical responses become ready while bulk ones still wait for selection
  task automatic b_rank_round(int source, int bulk_count, int critical_count, int first_index);
    /*verilator no_inline_task*/
    int bulk_tags[$];
    int critical_tags[$];
    int all[$];
    bit id_critical[int];
    bit classes[$];
    int bulk_before;
    int bulk_seen;
    int waited;
    string text;
    gx_txn_t txn;

    wait_idle("");
    apb_write('h300 + 8 * source, 8);
    apb_write('h304 + 8 * source, (18 << 16) | 1024);
    bready_hold[source] = 1;

    for (int i = 0; i < bulk_count; i++) begin
      txn = reg_txn(source, (source + 1 + i) % Nodes, 1, first_index + i, 1, 0);
      bulk_tags.push_back(txn.tag);
      id_critical[int'(txn.id)] = 0;
      write_queue[source].push_back(txn);
    end
    reg_wait_answered(bulk_tags, $sformatf("ranking at node %0d, bulk writes", source));

    for (int i = 0; i < critical_count; i++) begin
      txn = reg_txn(source, (source + 1 + i) % Nodes, 1, first_index + bulk_count + i, 1, 12);
      critical_tags.push_back(txn.tag);
      id_critical[int'(txn.id)] = 1;
      write_queue[source].push_back(txn);
    end
    reg_wait_answered(critical_tags, $sformatf("ranking at node %0d, critical writes", source));

    // Release and note the class of every B in the order presented
    bready_hold[source] = 0;
    waited = 0;
    while (classes.size() < bulk_count + critical_count && waited < 4000) begin
      @(posedge clk);
      waited++;
      if (init_rsp[source].b_valid === 1'b1 && init_req[source].b_ready === 1'b1) begin
        if (!id_critical.exists(int'(init_rsp[source].b.id))) begin
          reg_miss($sformatf("ranking at node %0d: B with ID 0x%02x, which no write of the round has",
                             source, init_rsp[source].b.id));
        end else begin
          classes.push_back(id_critical[int'(init_rsp[source].b.id)]);
        end
      end
    end

    // Only the responses already past selection may go before a critical one
    text = "";
    bulk_before = 0;
    bulk_seen = 0;
    foreach (classes[i]) begin
      text = {text, classes[i] ? " C" : " B"};
      if (!classes[i]) bulk_seen++;
      else bulk_before = bulk_seen;
    end
    $display("ranking at node %0d: %0d bulk and %0d critical BRESPs presented in the order%s",
             source, bulk_count, critical_count, text);
    if (classes.size() != bulk_count + critical_count) begin
      reg_miss($sformatf("ranking at node %0d: %0d of %0d BRESPs presented after BREADY rose", source,
                         classes.size(), bulk_count + critical_count));
    end
    if (bulk_before > BPlacesAhead) begin
      reg_miss($sformatf("ranking at node %0d: %0d bulk BRESPs went before the last critical one, expected at most the %0d already past selection",
                         source, bulk_before, BPlacesAhead));
    end

    all = bulk_tags;
    foreach (critical_tags[i]) all.push_back(critical_tags[i]);
    reg_wait_done(all, $sformatf("ranking at node %0d", source), 4000);
    apb_write('h304 + 8 * source, 18 << 16);
  endtask

  task automatic run_b_rank();
    /*verilator no_inline_task*/
    int nodes;
    if (Cfg.InitAsync != '0 || Cfg.TgtAsync != '0) fail("the ranking test needs a same-clock build");
    program_plain_map();
    reg_quiet_ports();
    reg_misses = 0;
    nodes = Nodes < 4 ? Nodes : 4;
    for (int node = 0; node < nodes; node++) b_rank_round(node, 2 * BPlacesAhead, 4, 40 * node);
    wait_idle("ranking");
    $display("%s: %0d checks missed over %0d initiators", target_name, reg_misses, nodes);
    if (reg_misses != 0) fail($sformatf("%0d ranking checks missed", reg_misses));
  endtask

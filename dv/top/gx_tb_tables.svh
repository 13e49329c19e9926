  // Full initiator ID tables and target return-ID tables

  int table_tags;

  // A one-beat burst of eight bytes, so that every port width and packing gives one network beat
  function automatic gx_txn_t table_txn(int source, int target, bit write, int id, int qos,
                                        int slot);
    gx_txn_t txn;
    txn = make_burst(source, Nodes, write, mapped_pages[target][(source + slot / 64) % 16],
                     port_bytes(Cfg.InitWidth[source]), id);
    txn.burst = BurstIncr;
    txn.size = 3;
    txn.len = 0;
    txn.addr = (txn.addr & ~longint'('hFFF)) + longint'(8 * (slot % 64) + 512 * (source % 8));
    txn.qos = 4'(qos);
    txn.lock = 0;
    txn.strobe_mode = 0;
    txn.tag = 300000 + table_tags;
    table_tags++;
    return txn;
  endfunction

  function automatic void table_send(gx_txn_t txn, int source);
    if (txn.write) write_queue[source].push_back(txn);
    else read_queue[source].push_back(txn);
  endfunction

  function automatic bit table_presented(int tag);
    return handle_of_tag.exists(tag) && gx_model_presented(handle_of_tag[tag]) != 0;
  endfunction

  // A stall is reported and the test goes on, so that one run shows every table that stalls;
  // the requests still go through once the hold is released
  task automatic table_wait_presented(string what, int tags[$], int cycles);
    /*verilator no_inline_task*/
    int waited;
    int seen;
    waited = 0;
    foreach (tags[i]) begin
      while (!table_presented(tags[i]) && waited <= cycles) begin
        @(posedge clk);
        waited++;
      end
    end
    seen = 0;
    foreach (tags[i]) seen += table_presented(tags[i]);
    if (seen != tags.size()) begin
      if (!late_kinds.exists("tables")) begin
        gx_model_dump(-1, 64);
        report_ports();
      end
      late_fail("tables", $sformatf("tables, %s: %0d of %0d requests at their targets after %0d cycles",
                                    what, seen, tags.size(), cycles));
    end
  endtask

  task automatic table_expect_held(string what, int tags[$], int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
    foreach (tags[i]) begin
      if (table_presented(tags[i])) begin
        late_fail("tables", $sformatf("tables, %s: request %0d of %0d reached its target while it should wait",
                                      what, i + 1, tags.size()));
      end
    end
  endtask

  // Critical class for AxQOS 8 and above at full rate, so that tokens never hold a request
  task automatic table_critical_on(int node);
    /*verilator no_inline_task*/
    apb_write('h300 + 8 * node, 8);
    apb_write('h304 + 8 * node, (18 << 16) | 1024);
  endtask

  // Sixteen IDs of one direction in flight at one initiator. An ID leaves flight once its last
  // response leaves the reorder buffer, and the converter behind it takes a few responses even
  // with RREADY or BREADY low, so we hold the responses at the subordinates instead.
  // A bulk read needs 16 free reorder buffer slots beyond its own, so in the small build 16 bulk
  // reads would leave no room and the seventeenth would wait for the buffer, not for its ID.
  // There every read is critical, and elsewhere half of the IDs are.
  task automatic initiator_table(int source, bit write);
    /*verilator no_inline_task*/
    int filled[$];
    int more[$];
    int held[$];
    int side[$];
    int critical;
    gx_txn_t txn;
    string what;
    what = $sformatf("initiator %0d %s IDs", source, write ? "write" : "read");
    critical = !write && Cfg.RobSlots <= 32 ? 16 : 8;
    for (int target = 0; target < Nodes; target++) response_hold[target] = 1;

    // Fill
    for (int index = 0; index < 16; index++) begin
      txn = table_txn(source, index % Nodes, write, id_map[source][index],
                      index < critical ? 12 : 2, index);
      filled.push_back(txn.tag);
      table_send(txn, source);
    end
    table_wait_presented({what, ", filling"}, filled, 3000);
    if (gx_model_ids_out(source, write) != 16) begin
      late_fail("tables", $sformatf("tables, %s: %0d IDs in flight after the fill, expected 16",
                                    what, gx_model_ids_out(source, write)));
    end

    // Full: more requests of IDs in flight, to the targets that hold their pairs, and the other
    // direction still go through
    for (int index = 0; index < 4; index++) begin
      txn = table_txn(source, (index + 6) % Nodes, write, id_map[source][index + 6],
                      index + 6 < critical ? 12 : 2, 16 + index);
      more.push_back(txn.tag);
      table_send(txn, source);
      txn = table_txn(source, index % Nodes, !write, id_map[source][32 + index], 2, 20 + index);
      side.push_back(txn.tag);
      table_send(txn, source);
    end
    table_wait_presented({what, ", IDs in flight while full"}, more, 3000);
    table_wait_presented({what, ", other direction while full"}, side, 3000);

    // A seventeenth ID waits, and an ID in flight behind it waits with it
    txn = table_txn(source, 0, write, id_map[source][16], critical == 16 ? 12 : 2, 24);
    held.push_back(txn.tag);
    table_send(txn, source);
    txn = table_txn(source, 10 % Nodes, write, id_map[source][10], 10 < critical ? 12 : 2, 25);
    held.push_back(txn.tag);
    table_send(txn, source);
    table_expect_held({what, ", seventeenth ID"}, held, 400);
    if (gx_model_ids_out(source, write) > 17) begin
      late_fail("tables", $sformatf("tables, %s: %0d IDs accepted", what,
                                    gx_model_ids_out(source, write)));
    end
    $display("tables: %s full with %0d IDs in flight, the seventeenth held for 400 cycles", what,
             gx_model_ids_out(source, write));

    // Drain
    for (int target = 0; target < Nodes; target++) response_hold[target] = 0;
    table_wait_presented({what, ", after the drain"}, held, 3000);
    wait_idle({what, " drained"});
  endtask

  // Return-ID entries of one direction and class at one target, held by its subordinate. Pairs
  // are spread over the sources, one manager ID each, with IDs apart for each class.
  function automatic gx_txn_t pair_txn(int target, bit write, bit crit, int pair, int slot);
    int source;
    int index;
    source = pair % Nodes;
    index = (crit ? 48 : 40) + pair / Nodes;
    return table_txn(source, target, write, id_map[source][index], crit ? 12 : 2, slot);
  endfunction

  task automatic target_table(int target, bit write);
    /*verilator no_inline_task*/
    int share;
    int outstanding;
    string what;
    share = Cfg.RetIdShare;
    what = $sformatf("target %0d %s return IDs", target, write ? "write" : "read");
    response_hold[target] = 1;
    outstanding = 0;

    for (int crit = 0; crit < 2; crit++) begin
      int filled[$];
      int more[$];
      int held[$];
      int go[$];
      int stay[$];
      int limit;
      gx_txn_t txn;
      string step;
      step = $sformatf("%s, %s", what, crit ? "critical" : "bulk");

      // Fill, then more requests of pairs that hold an entry
      for (int pair = 0; pair < share; pair++) begin
        txn = pair_txn(target, write, crit, pair, pair);
        filled.push_back(txn.tag);
        table_send(txn, pair % Nodes);
      end
      table_wait_presented({step, ", filling"}, filled, 4000);
      outstanding = share;
      if (gx_model_tgt_ids(target, write, crit) != share) begin
        late_fail("tables", $sformatf("tables, %s: %0d entries in use after the fill, expected %0d",
                                      step, gx_model_tgt_ids(target, write, crit), share));
      end
      for (int pair = 0; pair < 4; pair++) begin
        txn = pair_txn(target, write, crit, pair, 32 + pair);
        more.push_back(txn.tag);
        table_send(txn, pair % Nodes);
      end

      // With nothing answered, a write piece also waits for one of the 16 write trackers of its
      // class, and a read for response staging room (16 slots for critical reads)
      limit = write || crit ? 16 : Cfg.RespStageSlots - 16;
      for (int i = 0; i < more.size(); i++) begin
        if (outstanding + i < limit) go.push_back(more[i]);
        else stay.push_back(more[i]);
      end
      table_wait_presented({step, ", pairs with an entry while full"}, go, 3000);
      table_expect_held({step, write ? ", pieces past the write trackers" : ", reads past the staging room"},
                        stay, stay.size() != 0 ? 300 : 0);

      // New pairs wait on their VC while the table is full
      for (int pair = share; pair < share + 2; pair++) begin
        txn = pair_txn(target, write, crit, pair, 48 + pair);
        held.push_back(txn.tag);
        table_send(txn, pair % Nodes);
      end
      table_expect_held({step, ", new pairs"}, held, 400);
      if (gx_model_tgt_ids(target, write, crit) != share) begin
        late_fail("tables", $sformatf("tables, %s: %0d entries in use while full, expected %0d",
                                      step, gx_model_tgt_ids(target, write, crit), share));
      end
      $display("tables: %s holds %0d of %0d entries, two new pairs held for 400 cycles", step,
               gx_model_tgt_ids(target, write, crit), share);
    end

    response_hold[target] = 0;
    wait_idle({what, " drained"});
  endtask

  task automatic run_full_tables();
    /*verilator no_inline_task*/
    int source;
    int target;
    program_plain_map();
    request_gap_pct = 0;
    ar_ready_pct = 90;
    aw_ready_pct = 90;
    w_ready_pct = 90;
    latency_min = 1;
    latency_max = 20;
    rready_pct = 100;
    bready_pct = 100;
    gx_model_check_id_limit(1);
    for (int node = 0; node < Nodes; node++) table_critical_on(node);
    for (int round = 0; round < rounds; round++) begin
      source = $urandom_range(Nodes - 1);
      target = $urandom_range(Nodes - 1);
      $display("tables round %0d: initiator %0d, target %0d", round, source, target);
      initiator_table(source, 0);
      initiator_table(source, 1);
      target_table(target, 0);
      target_table(target, 1);
    end
    gx_model_check_id_limit(0);
  endtask

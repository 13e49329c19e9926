  // Requests waiting inside an initiator port: QoS writes while they wait, and reads held by
  // RREADY at a narrow port

  // The narrowest mesh-clock initiator that takes flit-width beats
  function automatic int waiting_source();
    int best;
    best = -1;
    for (int node = 0; node < Nodes; node++) begin
      if (Cfg.InitAsync[node] || port_bytes(Cfg.InitWidth[node]) < Cfg.FlitWidth / 8) continue;
      if (best < 0 || Cfg.InitWidth[node] < Cfg.InitWidth[best]) best = node;
    end
    if (best < 0) fail("no mesh-clock initiator as wide as the flit");
    return best;
  endfunction

  // Wait until the port has held a request of the channel for a while without a handshake
  task automatic wait_for_held(int source, bit write, int limit);
    /*verilator no_inline_task*/
    int held;
    held = 0;
    for (int cycle = 0; cycle < limit && held < 50; cycle++) begin
      @(posedge clk);
      if (write ? init_req[source].aw_valid && !init_rsp[source].aw_ready
          : init_req[source].ar_valid && !init_rsp[source].ar_ready) begin
        held++;
      end else begin
        held = 0;
      end
    end
    if (held < 50) begin
      fail($sformatf("initiator %0d: no %s waited at the port within %0d cycles", source,
                     write ? "AW" : "AR", limit));
    end
  endtask

  // Bulk bursts of AxQOS 8 wait in the port, then the threshold or the rate changes their class
  task automatic run_qos_waiting();
    /*verilator no_inline_task*/
    string change;
    bit write;
    int source;
    int target;
    int count;
    int accepted;
    if (!$value$plusargs("change=%s", change)) change = "thresh";
    write = $test$plusargs("waiting_writes");
    source = waiting_source();
    target = (source + 1) % Nodes;
    program_plain_map();
    request_gap_pct = 0;
    w_lead_pct = 0;
    aw_back_to_back = 1;

    // Threshold 15 keeps AxQOS 8 bulk. For the rate change the threshold is 4, so the bursts are
    // critical until the rate is zero.
    apb_write('h300 + 8 * source, change == "rate" ? 4 : 15);
    apb_write('h304 + 8 * source, (18 << 16) | 512);
    $display("waiting %s: initiator %0d to target %0d, then a %s change", write ? "writes" : "reads",
             source, target, change);

    // Reads fill the reorder buffer under RREADY low, writes get no W beat. Critical reads may
    // take the whole reorder buffer, so they need more to wait at the port.
    count = write ? 9 : change == "rate" ? 16 : 12;
    if (write) w_hold[source] = 1;
    else rready_hold[source] = 1;
    for (int index = 0; index < count; index++) begin
      gx_txn_t txn;
      txn = qos_piece(source, target, write, write ? 4 : 16, 8, id_map[source][index]);
      // A page of its own, so that the model can tell the bursts apart at the target
      txn.addr = mapped_pages[target][index] << 12;
      if (write) write_queue[source].push_back(txn);
      else read_queue[source].push_back(txn);
    end
    wait_for_held(source, write, 2000);
    accepted = write ? aw_accept_cycles[source].size() : ar_accept_cycles[source].size();
    $display("waiting %s: %0d of %0d handshaken at mesh cycle %0d, the next one held",
             write ? "writes" : "reads", accepted, count, mesh_cycle);

    if (change == "rate") begin
      apb_write('h304 + 8 * source, 18 << 16);
      repeat (50) @(posedge clk);
      apb_write('h304 + 8 * source, (18 << 16) | 512);
    end else begin
      apb_write('h300 + 8 * source, 4);
    end
    repeat (100) @(posedge clk);
    w_hold[source] = 0;
    rready_hold[source] = 0;
    wait_idle($sformatf("waiting %s", write ? "writes" : "reads"));

    // The burst held at the buffer head leaves it after the threshold write, so it is critical
    $display("waiting %s: %0d bursts accepted before the change took the other class",
             write ? "writes" : "reads", gx_model_stat(StatClassChanged));
    if (change == "thresh" && gx_model_stat(StatClassChanged) == 0) begin
      fail("no burst held at the port when the threshold was written became critical");
    end
  endtask

  // Single-beat reads to random targets offered back to back at a narrow mesh-clock port with
  // RREADY low, so that the port's read tracking fills while an AR is offered
  task automatic run_narrow_hold();
    /*verilator no_inline_task*/
    int source;
    int count;
    int port;
    if (!$value$plusargs("source=%d", source)) source = 1;
    if (!$value$plusargs("reads=%d", count)) count = 84;
    if (source >= Nodes || Cfg.InitAsync[source]) begin
      fail($sformatf("initiator %0d is not a mesh-clock port", source));
    end
    port = port_bytes(Cfg.InitWidth[source]);
    program_plain_map();
    request_gap_pct = 0;
    rready_hold[source] = 1;
    $display("narrow hold: %0d single-beat reads at initiator %0d (%0d bits) with RREADY low", count,
             source, 8 * port);
    for (int index = 0; index < count; index++) begin
      gx_txn_t txn;
      int target;
      target = $urandom_range(Nodes - 1);
      txn = make_burst(source, Nodes, 0, mapped_pages[target][$urandom_range(15)], port,
                       id_map[source][$urandom_range(7)]);
      txn.burst = BurstIncr;
      txn.len = 0;
      txn.lock = 0;
      read_queue[source].push_back(txn);
    end
    wait_for_held(source, 0, 3000);
    repeat (400) @(posedge clk);
    $display("narrow hold: %0d reads handshaken by mesh cycle %0d, RREADY released",
             ar_accept_cycles[source].size(), mesh_cycle);
    rready_hold[source] = 0;
    wait_idle("narrow hold");
  endtask

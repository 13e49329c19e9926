  // Resets falling just before a rising edge of clk at the mesh-clock ports

  // The reset inputs fall this long before the next rising edge of clk, with clk low
  localparam real ResetLeadNs = 0.04;
  localparam int EdgeSearchCycles = 20000;

  realtime mesh_edge_time;
  bit      apb_edge_watch = 1'b0;
  int      window_accepts;

  always @(posedge clk) mesh_edge_time = $realtime;

  // APB and irq belong to the mesh, so they move only at a rising edge of clk, whichever reset falls
  always @(apb_pready or apb_prdata or apb_pslverr or irq) begin
    if (apb_edge_watch && $realtime != mesh_edge_time) begin
      fail($sformatf("apb_pready, apb_prdata, apb_pslverr or irq changed %0.3f ns after the last rising edge of clk",
                     $realtime - mesh_edge_time));
    end
  end

  task automatic wait_lead();
    #(MeshPeriodPs / 2000.0 - ResetLeadNs);
  endtask

  // Bursts of 16 beats from every initiator to one target, one read and one write each, topped
  // up while their queues run low
  task automatic feed_target(int target);
    /*verilator no_inline_task*/
    for (int source = 0; source < Nodes; source++) begin
      for (int write = 0; write < 2; write++) begin
        gx_txn_t txn;
        int port;
        if ((write ? write_queue[source].size() : read_queue[source].size()) >= 2) continue;
        port = port_bytes(Cfg.InitWidth[source]);
        txn = make_burst(source, Nodes, bit'(write), mapped_pages[target][$urandom_range(15)], port,
                         pick_id(source));
        txn.burst = BurstIncr;
        txn.size = $clog2(port);
        txn.len = 15;
        txn.addr = txn.addr & ~longint'('hFFF);
        txn.lock = 0;
        if (write) write_queue[source].push_back(txn);
        else read_queue[source].push_back(txn);
      end
    end
  endtask

  // Mesh reset: falls off an edge, held for a while, and released with an AXI read at a
  // mesh-clock initiator waiting to be presented in the first cycle after the release
  task automatic mesh_reset_fall(string what);
    /*verilator no_inline_task*/
    wait_lead();
    $display("mesh reset falls %0.3f ns before mesh edge %0d: %s", ResetLeadNs, mesh_cycle + 1, what);
    rst_n = 1'b0;
    mesh_resets++;
    gx_model_mesh_reset(1, now_ps());
    for (int node = 0; node < Nodes; node++) begin
      random_reads[node] = 0;
      random_writes[node] = 0;
      read_queue[node].delete();
      write_queue[node].delete();
    end
  endtask

  task automatic mesh_reset_release(int source);
    /*verilator no_inline_task*/
    gx_txn_t txn;
    repeat ($urandom_range(20, 10)) @(posedge clk);
    txn = random_txn(source, Nodes, 0, port_bytes(Cfg.InitWidth[source]));
    @(negedge clk);
    read_queue[source].push_front(txn);
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    gx_model_mesh_reset(0, now_ps());
    $display("mesh reset released at mesh cycle %0d, %0d requests accepted at the port after it fell",
             mesh_cycle, window_accepts);
  endtask

  // Handshakes at one initiator port from the reset until its release
  task automatic count_window_accepts(int node);
    /*verilator no_inline_task*/
    window_accepts = 0;
    fork
      begin
        while (!rst_n) begin
          @(posedge clk);
          if (init_req[node].ar_valid && init_rsp[node].ar_ready) window_accepts++;
          if (init_req[node].aw_valid && init_rsp[node].aw_ready) window_accepts++;
        end
      end
    join_none
  endtask

  // (a) The mesh reset in the cycle of an AR or AW handshake at a mesh-clock initiator
  task automatic mesh_reset_at_handshake(int node, bit write);
    /*verilator no_inline_task*/
    int cycles;
    request_gap_pct = 0;
    for (cycles = 0; cycles < EdgeSearchCycles; cycles++) begin
      @(negedge clk);
      if (write ? init_req[node].aw_valid && init_rsp[node].aw_ready
          : init_req[node].ar_valid && init_rsp[node].ar_ready) begin
        break;
      end
      if (read_queue[node].size() == 0 && write_queue[node].size() == 0) feed_target((node + 1) % Nodes);
    end
    if (cycles == EdgeSearchCycles) fail($sformatf("initiator %0d: no %s handshake to reset in", node, write ? "AW" : "AR"));
    mesh_reset_fall($sformatf("%s handshake at initiator %0d", write ? "AW" : "AR", node));
    count_window_accepts(node);
    mesh_reset_release(node);
    request_gap_pct = 30;
  endtask

  // (b) The mesh reset in the middle of a W burst with WREADY high at a mesh-clock target
  task automatic mesh_reset_in_w_burst(int target);
    /*verilator no_inline_task*/
    int beat;
    int cycles;
    w_ready_pct = 100;
    w_gap_pct = 0;
    beat = 0;
    for (cycles = 0; cycles < EdgeSearchCycles; cycles++) begin
      @(posedge clk);
      if (tgt_req[target].w_valid && tgt_rsp[target].w_ready) beat = tgt_req[target].w.last ? 0 : beat + 1;
      @(negedge clk);
      if (beat != 0 && tgt_req[target].w_valid && tgt_rsp[target].w_ready && !tgt_req[target].w.last) break;
      feed_target(target);
    end
    if (cycles == EdgeSearchCycles) fail($sformatf("target %0d: no W burst to reset in", target));
    mesh_reset_fall($sformatf("W beat %0d of a burst at target %0d", beat, target));
    count_window_accepts(waiting_initiator());
    mesh_reset_release(waiting_initiator());
    w_ready_pct = 75;
    w_gap_pct = 20;
  endtask

  // (b) The mesh reset in the first cycle in which an AR is presented at a mesh-clock target,
  // with ARREADY low so that the AR must stay until its handshake after the reset
  task automatic mesh_reset_at_first_ar(int target);
    /*verilator no_inline_task*/
    int cycles;
    bit was_valid;
    was_valid = 1;
    for (cycles = 0; cycles < EdgeSearchCycles; cycles++) begin
      @(negedge clk);
      if (tgt_req[target].ar_valid && !was_valid && ar_ready_hold[target]) break;
      was_valid = tgt_req[target].ar_valid;
      ar_ready_hold[target] = !tgt_req[target].ar_valid;
      feed_target(target);
    end
    if (cycles == EdgeSearchCycles) begin
      report_ports();
      fail($sformatf("target %0d: no AR presented to reset in", target));
    end
    mesh_reset_fall($sformatf("first cycle of an AR at target %0d", target));
    count_window_accepts(waiting_initiator());
    repeat (8) @(posedge clk);
    ar_ready_hold[target] = 0;
    mesh_reset_release(waiting_initiator());
  endtask

  function automatic int waiting_initiator();
    for (int node = 0; node < Nodes; node++) if (!Cfg.InitAsync[node]) return node;
    return 0;
  endfunction

  // (c) An initiator port reset with BREADY and RREADY held low and responses waiting
  task automatic init_reset_with_responses(int node);
    /*verilator no_inline_task*/
    int cycles;
    gx_txn_t txn;
    rready_hold[node] = 1;
    bready_hold[node] = 1;
    for (cycles = 0; cycles < EdgeSearchCycles; cycles++) begin
      @(negedge clk);
      if (init_rsp[node].b_valid && init_rsp[node].r_valid && gx_model_outstanding(node) > 4) break;
      feed_target((node + 1 + cycles / 500) % Nodes);
    end
    if (cycles == EdgeSearchCycles) fail($sformatf("initiator %0d: no B and R waiting to reset in", node));
    repeat (20) @(posedge clk);
    @(negedge clk);
    wait_lead();
    $display("initiator reset at node %0d falls %0.3f ns before mesh edge %0d, %0d transactions outstanding",
             node, ResetLeadNs, mesh_cycle + 1, gx_model_outstanding(node));
    init_rst_n[node] = 1'b0;
    gx_model_init_reset(node);
    random_reads[node] = 0;
    random_writes[node] = 0;
    read_queue[node].delete();
    write_queue[node].delete();
    repeat ($urandom_range(30, 3)) @(posedge clk);
    rready_hold[node] = 0;
    bready_hold[node] = 0;

    // A read presented in the first cycle after the release, then more traffic of this port
    txn = random_txn(node, Nodes, 0, port_bytes(Cfg.InitWidth[node]));
    read_queue[node].push_back(txn);
    random_reads[node] = txns_per_node / 2;
    random_writes[node] = txns_per_node / 2;
    release_at_edge(node, 0);
  endtask

  // (c) A target port reset with a W beat and an R beat at the port, an AR or a B there too, and
  // more owed
  task automatic tgt_reset_in_traffic(int target);
    /*verilator no_inline_task*/
    int cycles;
    int source;
    gx_txn_t txn;
    latency_min = 1;
    latency_max = 6;
    ar_ready_pct = 40;
    for (cycles = 0; cycles < EdgeSearchCycles; cycles++) begin
      @(negedge clk);
      if (tgt_req[target].w_valid && tgt_rsp[target].r_valid
          && (tgt_req[target].ar_valid || tgt_rsp[target].b_valid) && gx_model_owed(target) >= 3) begin
        break;
      end
      feed_target(target);
    end
    if (cycles == EdgeSearchCycles) fail($sformatf("target %0d: no W and R with an AR or a B to reset in", target));
    wait_lead();
    $display("target reset at node %0d falls %0.3f ns before mesh edge %0d, %0d requests owed there", target,
             ResetLeadNs, mesh_cycle + 1, gx_model_owed(target));
    tgt_rst_n[target] = 1'b0;
    gx_model_tgt_reset(target, now_ps());
    repeat ($urandom_range(30, 3)) @(posedge clk);
    latency_min = 1;
    latency_max = 30;
    ar_ready_pct = 70;

    // A read of the target waiting at a mesh-clock initiator, presented in the first cycle after
    // the release
    source = waiting_initiator();
    txn = make_burst(source, Nodes, 0, mapped_pages[target][0], port_bytes(Cfg.InitWidth[source]),
                     pick_id(source));
    txn.lock = 0;
    @(negedge clk);
    read_queue[source].push_front(txn);
    release_at_edge(target, 1);
  endtask

  task automatic run_reset_edge();
    /*verilator no_inline_task*/
    string kind;
    bit at_target;
    bit mesh;
    int ports[$];
    int parts;
    int part;
    int kept;
    if (!$value$plusargs("edge_case=%s", kind)) kind = "init_ar";
    at_target = kind == "tgt_w" || kind == "tgt_ar" || kind == "tgt_port";
    mesh = kind != "init_port" && kind != "tgt_port";
    if (!$value$plusargs("edge_parts=%d", parts)) parts = 1;
    if (!$value$plusargs("edge_part=%d", part)) part = 0;
    for (int node = 0; node < Nodes; node++) begin
      if (at_target ? !Cfg.TgtAsync[node] : !Cfg.InitAsync[node]) begin
        // A long case runs as several tests, each with every parts-th port
        if (kept % parts == part) ports.push_back(node);
        kept++;
      end
    end
    if (ports.size() == 0) fail("the build has no mesh-clock port of this kind");
    fill_gap_limit = 3;
    apb_edge_watch = 1;

    foreach (ports[i]) begin
      string round;
      round = $sformatf("%s at %s %0d", kind, at_target ? "target" : "initiator", ports[i]);
      program_plain_map();
      start_random(txns_per_node);
      repeat (100) @(posedge clk);
      case (kind)
        "init_ar": mesh_reset_at_handshake(ports[i], 0);
        "init_aw": mesh_reset_at_handshake(ports[i], 1);
        "tgt_w": mesh_reset_in_w_burst(ports[i]);
        "tgt_ar": mesh_reset_at_first_ar(ports[i]);
        "init_port": init_reset_with_responses(ports[i]);
        "tgt_port": tgt_reset_in_traffic(ports[i]);
        default: fail($sformatf("unknown reset edge case '%s'", kind));
      endcase
      wait_idle(round);
      check_error_log(round);

      // The network goes on for every port, with the region table set again after a mesh reset
      if (mesh) program_plain_map();
      start_random(txns_per_node / 2);
      wait_idle($sformatf("traffic after %s", round));
    end
  endtask

// Anchoring target at the top level: head-to-tail cycles of 17-flit packets through the real interfaces

  localparam int PerfLimit = 19;
  localparam int PerfLoadPermille = 400;
  localparam real ThroughputTarget = 0.40;

  gx_link_attrib_pkg::gx_link_attrib #(gx_payload_width(Cfg)) perf_attrib;
  bit     perf_watching;
  bit     perf_counting;
  bit     perf_generating;
  int     perf_load_permille = PerfLoadPermille;
  int     perf_queue_cap = 0;
  longint perf_refused_flits;
  longint perf_window_start;
  longint perf_window_end;
  int     perf_spans[$];
  longint perf_offered_flits;
  longint perf_window_flits;
  string  perf_late_text[$];

  // Per node over the window: offered, injected and ejected flits, and target ejection stalls
  typedef enum int {
    StallFull,
    StallStageFull,
    StallWriteEntry,
    StallAwQueue,
    StallReadEntry,
    StallReadRoom,
    StallArBusy,
    NumStalls
  } perf_stall_e;

  longint perf_node_offered[Nodes];
  longint perf_node_injected[Nodes];
  longint perf_node_ejected[Nodes];
  longint perf_node_stall[Nodes][NumStalls];
  int     perf_node_queued[Nodes];
  longint perf_node_ar_wait[Nodes];
  longint perf_node_aw_wait[Nodes];
  longint perf_node_w_wait[Nodes];

  function automatic bit perf_in_window();
    return mesh_cycle >= perf_window_start && mesh_cycle < perf_window_end;
  endfunction

  for (genvar n = 0; n < Nodes; n++) begin : g_perf_probe
    localparam int Bulk = 0;

    always @(posedge clk) begin
      if (perf_counting && rst_n && perf_in_window()) begin
        if (dut.u_mesh.inj_ctl[n].valid) perf_node_injected[n]++;
        if (init_req[n].ar_valid && !init_rsp[n].ar_ready) perf_node_ar_wait[n]++;
        if (init_req[n].aw_valid && !init_rsp[n].aw_ready) perf_node_aw_wait[n]++;
        if (init_req[n].w_valid && !init_rsp[n].w_ready) perf_node_w_wait[n]++;
        if (dut.u_mesh.link_ctl[n][PortLocal].valid) perf_node_ejected[n]++;
        if (dut.g_tile[n].u_tile.u_target.u_req.ej_full[Bulk]) perf_node_stall[n][StallFull]++;
        if (dut.g_tile[n].u_tile.u_target.u_req.front_valid[Bulk]
            && !dut.g_tile[n].u_tile.u_target.u_req.ej_pop[Bulk]) begin
          if (dut.g_tile[n].u_tile.u_target.u_req.is_write[Bulk]) begin
            if (!dut.g_tile[n].u_tile.u_target.u_req.stage_fits[Bulk]) perf_node_stall[n][StallStageFull]++;
            else if (!dut.g_tile[n].u_tile.u_target.u_req.wr_lookup_ok[Bulk]) perf_node_stall[n][StallWriteEntry]++;
            else if (dut.g_tile[n].u_tile.u_target.u_req.awq_full[Bulk]) perf_node_stall[n][StallAwQueue]++;
          end
          if (dut.g_tile[n].u_tile.u_target.u_req.is_read[Bulk]) begin
            if (!dut.g_tile[n].u_tile.u_target.u_req.rd_lookup_ok[Bulk]) perf_node_stall[n][StallReadEntry]++;
            else if (!dut.g_tile[n].u_tile.u_target.u_req.read_fits[Bulk]) perf_node_stall[n][StallReadRoom]++;
            else perf_node_stall[n][StallArBusy]++;
          end
        end
      end
    end
  end

  function automatic void perf_report_nodes(int window);
    real offered;
    real injected;
    real ejected;
    offered = 0;
    injected = 0;
    ejected = 0;
    $display("%s: per node over the window, flits per cycle, cycles of AR, AW and W waiting at the initiator port, and target ejection stall cycles:",
             target_name);
    $display("%s:   %4s %5s %5s %8s %8s %8s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s", target_name, "node",
             "init", "tgt", "offered", "injected", "ejected", "queued", "AR", "AW", "W", "full", "stage",
             "wentry", "awq", "rentry", "rroom", "ar");
    for (int node = 0; node < Nodes; node++) begin
      $display("%s:   %4d %5d %5d %8.3f %8.3f %8.3f %6d %6d %6d %6d %6d %6d %6d %6d %6d %6d %6d", target_name,
               node, port_bytes(Cfg.InitWidth[node]) * 8, port_bytes(Cfg.TgtWidth[node]) * 8,
               real'(perf_node_offered[node]) / window, real'(perf_node_injected[node]) / window,
               real'(perf_node_ejected[node]) / window, perf_node_queued[node], perf_node_ar_wait[node],
               perf_node_aw_wait[node], perf_node_w_wait[node], perf_node_stall[node][StallFull],
               perf_node_stall[node][StallStageFull], perf_node_stall[node][StallWriteEntry],
               perf_node_stall[node][StallAwQueue], perf_node_stall[node][StallReadEntry],
               perf_node_stall[node][StallReadRoom], perf_node_stall[node][StallArBusy]);
      offered += real'(perf_node_offered[node]) / (Nodes * window);
      injected += real'(perf_node_injected[node]) / (Nodes * window);
      ejected += real'(perf_node_ejected[node]) / (Nodes * window);
    end
    $display("%s: over the window of %0d cycles, per node and cycle: offered %0.3f, injected %0.3f, ejected %0.3f flits",
             target_name, window, offered, injected, ejected);
  endfunction

  // Request and response flits of a 16-beat burst. A modifiable burst of a manager narrower
  // than the flit is packed into flit-width beats, and the write responses of the pieces of a
  // burst come back as one flit.
  function automatic int perf_flits(int node, gx_txn_t txn);
    int bytes;
    int data;
    int pieces;
    bytes = port_bytes(Cfg.InitWidth[node]);
    if (bytes < Cfg.FlitWidth / 8 && !txn.cache[1]) data = 16;
    else data = 16 * bytes / (Cfg.FlitWidth / 8);
    pieces = (data + MaxPacketBeats - 1) / MaxPacketBeats;
    return txn.write ? data + pieces + 1 : data + 2 * pieces;
  endfunction

  // A full-width, aligned 16-beat INCR burst to a random page of another node's target
  function automatic gx_txn_t perf_txn(int node, bit write);
    gx_txn_t txn;
    int target;
    int bytes;
    int span;
    target = (node + 1 + $urandom_range(Nodes - 2)) % Nodes;
    bytes = port_bytes(Cfg.InitWidth[node]);
    txn = make_burst(node, Nodes, write,
                     mapped_pages[target][$urandom_range(mapped_pages[target].size() - 1)], bytes,
                     pick_id(node));
    span = 16 * bytes;
    txn.burst = BurstIncr;
    txn.size = $clog2(bytes);
    txn.len = 15;
    txn.lock = 0;
    txn.qos = 0;
    txn.strobe_mode = 0;
    txn.addr = txn.addr - txn.addr % 4096 + longint'(span * $urandom_range(4096 / span - 1));
    return txn;
  endfunction

  // Every source holds its next transaction and sends it with probability load / flits in each
  // cycle, so it offers exactly the load in flits on average whatever the mix of sizes. With a
  // queue cap, a source whose read or write queue is full refuses the transaction but still
  // counts it as offered.
  gx_txn_t perf_next[Nodes];
  bit      perf_next_valid[Nodes];

  always @(posedge clk) begin
    if (perf_generating) begin
      for (int node = 0; node < Nodes; node++) begin
        int flits;
        if (!perf_next_valid[node]) begin
          perf_next[node] = perf_txn(node, $urandom_range(1));
          perf_next_valid[node] = 1;
        end
        flits = perf_flits(node, perf_next[node]);
        if ($urandom_range(1000 * flits - 1) >= perf_load_permille) continue;
        perf_next_valid[node] = 0;
        perf_offered_flits += flits;
        if (perf_in_window()) perf_node_offered[node] += flits;
        if (perf_queue_cap != 0 && (perf_next[node].write ? write_queue[node].size()
                                                          : read_queue[node].size()) >= perf_queue_cap) begin
          if (perf_in_window()) perf_refused_flits += flits;
          continue;
        end
        if (perf_next[node].write) write_queue[node].push_back(perf_next[node]);
        else read_queue[node].push_back(perf_next[node]);
      end
    end
  end

  // Links of the mesh into the attribution, and every finished 17-flit packet measured
  always @(posedge clk) begin
    if (perf_watching && !rst_n) perf_attrib.reset();
    if (perf_watching && rst_n) begin
      for (int node = 0; node < Nodes; node++) begin
        perf_attrib.inj_ctl[node] = dut.u_mesh.inj_ctl[node];
        perf_attrib.inj_payload[node] = dut.u_mesh.inj_payload[node];
        perf_attrib.inj_credit_in[node] = dut.u_mesh.inj_rev[node].credit;
        for (int port = 0; port < NumPorts; port++) begin
          perf_attrib.out_ctl[node][port] = dut.u_mesh.link_ctl[node][port];
          perf_attrib.out_payload[node][port] = dut.u_mesh.link_payload[node][port];
          perf_attrib.out_credit_in[node][port] = dut.u_mesh.link_rev[node][port].credit;
          perf_attrib.anchored[node][port] = dut.u_mesh.link_anchored[node][port];
        end
        if (dut.u_mesh.link_ctl[node][PortLocal].valid && mesh_cycle >= perf_window_start
            && mesh_cycle < perf_window_end) begin
          perf_window_flits++;
        end
      end
      perf_attrib.step();
      if (perf_attrib.errors.size() != 0) fail(perf_attrib.errors[0]);
      while (perf_attrib.finished.size() != 0) begin
        gx_link_attrib_pkg::gx_attrib_packet_t packet;
        packet = perf_attrib.finished.pop_front();
        if (packet.len != MaxPacketFlits || gx_vc_is_crit(gx_vc_t'(packet.vc))) continue;
        if (packet.inject_cycle < perf_attrib.cycle - (mesh_cycle - perf_window_start)) continue;
        if (packet.inject_cycle >= perf_attrib.cycle - (mesh_cycle - perf_window_end)) continue;
        perf_spans.push_back(int'(packet.eject_tail - packet.eject_head));
        perf_attrib.account(packet, PerfLimit);
        if (packet.eject_tail - packet.eject_head > PerfLimit && perf_late_text.size() < 40) begin
          perf_late_text.push_back(perf_attrib.describe(packet));
        end
      end
    end
  end

  // Plain map, fast subordinates and managers, anchoring on every port unless +anchor_en says
  task automatic perf_settings();
    /*verilator no_inline_task*/
    int anchor_en;
    if (!$value$plusargs("anchor_en=%h", anchor_en)) anchor_en = 'h1F;
    program_plain_map();
    for (int node = 0; node < Nodes; node++) apb_write('h200 + 4 * node, anchor_en);
    apb_write('h050, 16);
    request_gap_pct = 0;
    w_gap_pct = 0;
    w_lead_pct = 0;
    rready_pct = 100;
    bready_pct = 100;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    interleave_pct = 0;
    latency_min = 1;
    latency_max = 8;
    perf_offered_flits = 0;
    perf_refused_flits = 0;
    perf_window_flits = 0;
    foreach (perf_node_offered[node]) begin
      perf_node_offered[node] = 0;
      perf_node_injected[node] = 0;
      perf_node_ejected[node] = 0;
      perf_node_ar_wait[node] = 0;
      perf_node_aw_wait[node] = 0;
      perf_node_w_wait[node] = 0;
      foreach (perf_node_stall[node][stall]) perf_node_stall[node][stall] = 0;
    end
  endtask

  task automatic run_perf();
    /*verilator no_inline_task*/
    int warmup;
    int window;
    int on_time;
    int histogram[int];
    real share;
    real accepted;

    if (!$value$plusargs("warmup=%d", warmup)) warmup = 1000;
    if (!$value$plusargs("window=%d", window)) window = 3000;
    if (Cfg.LinkStages != 0) fail("the link attribution assumes routers joined without link stages");
    perf_settings();

    perf_attrib = new(Cfg.MeshX, Cfg.MeshY, Cfg.VcDepth);
    perf_window_start = mesh_cycle + warmup;
    perf_window_end = perf_window_start + window;
    perf_watching = 1;
    perf_counting = 1;
    perf_generating = 1;
    while (mesh_cycle < perf_window_end) @(posedge clk);
    perf_generating = 0;
    foreach (perf_node_queued[node]) perf_node_queued[node] = read_queue[node].size() + write_queue[node].size();
    wait_idle(target_name);
    perf_watching = 0;
    perf_counting = 0;

    accepted = real'(perf_window_flits) / real'(Nodes * window);
    if (perf_spans.size() == 0) fail("perf: no 17-flit packet measured");
    on_time = 0;
    foreach (perf_spans[index]) begin
      if (perf_spans[index] <= PerfLimit) on_time++;
      if (histogram.exists(perf_spans[index])) histogram[perf_spans[index]]++;
      else histogram[perf_spans[index]] = 1;
      if (perf_spans[index] < MaxPacketFlits - 1) fail($sformatf("perf: %0d cycles head to tail", perf_spans[index]));
    end
    foreach (perf_late_text[index]) $display("%s: late packet %s", target_name, perf_late_text[index]);
    foreach (histogram[span]) $display("%s: %0d packets took %0d cycles head to tail", target_name, histogram[span], span);
    perf_attrib.report(target_name);
    perf_attrib.report_span(target_name);
    perf_report_nodes(window);
    share = 100.0 * real'(on_time) / real'(perf_spans.size());
    $display("%s: 16-beat writes and reads, offered %0.3f flits per node per cycle, ejected %0.3f in the window of %0d cycles",
             target_name, real'(perf_offered_flits) / real'(Nodes * (warmup + window)), accepted, window);
    $display("%s: %0d of %0d packets of 17 flits (%0.1f%%) within %0d cycles head to tail",
             target_name, on_time, perf_spans.size(), share, PerfLimit);
    if (on_time * 10 < perf_spans.size() * 9) begin
      fail($sformatf("perf: %0.1f%% of 17-flit packets within %0d cycles, requirement at least 90%%",
                     share, PerfLimit));
    end
  endtask

  // Uniform-random 16-beat reads and writes at the offered load of +load (flits per node and
  // cycle, in thousandths), each source holding at most +queue_cap waiting reads and as many writes
  task automatic run_throughput();
    /*verilator no_inline_task*/
    int warmup;
    int window;
    real offered;
    real refused;
    real accepted;

    if (!$value$plusargs("warmup=%d", warmup)) warmup = 1000;
    if (!$value$plusargs("window=%d", window)) window = 2000;
    if (!$value$plusargs("load=%d", perf_load_permille)) perf_load_permille = 1000;
    if (!$value$plusargs("queue_cap=%d", perf_queue_cap)) perf_queue_cap = 4;
    if (perf_queue_cap < 1) fail("throughput: the queue cap must be at least one transaction");
    perf_settings();

    perf_window_start = mesh_cycle + warmup;
    perf_window_end = perf_window_start + window;
    perf_counting = 1;
    perf_generating = 1;
    while (mesh_cycle < perf_window_end) @(posedge clk);
    perf_generating = 0;
    perf_counting = 0;
    foreach (perf_node_queued[node]) perf_node_queued[node] = read_queue[node].size() + write_queue[node].size();
    wait_idle(target_name);

    perf_report_nodes(window);
    offered = 0;
    accepted = 0;
    foreach (perf_node_offered[node]) begin
      offered += real'(perf_node_offered[node]) / (Nodes * window);
      accepted += real'(perf_node_ejected[node]) / (Nodes * window);
    end
    refused = real'(perf_refused_flits) / (Nodes * window);
    $display("%s: offered %0.3f, refused at the sources %0.3f, accepted %0.3f flits per node per cycle (%s build, load setting %0.3f)",
             target_name, offered, refused, accepted, BuildName, perf_load_permille / 1000.0);

    // Nothing lost before the figure counts. The requirement is checked at a full flit per node
    // and cycle offered, far past saturation, and lower loads of the sweep only report.
    model_check(gx_model_final_check(), "final check");
    if (gx_model_errors() != 0) fail($sformatf("%0d model errors", gx_model_errors()));
    if (perf_load_permille >= 1000 && accepted < ThroughputTarget) begin
      fail($sformatf("throughput: %0.3f flits per node per cycle accepted at saturation, requirement at least %0.2f",
                     accepted, ThroughputTarget));
    end
  endtask

// Anchoring target at the top level: head-to-tail cycles of 17-flit packets through the real interfaces

  localparam int PerfLimit = 19;
  localparam int PerfLoadPermille = 400;

  gx_link_attrib_pkg::gx_link_attrib #(gx_payload_width(Cfg)) perf_attrib;
  bit     perf_watching;
  bit     perf_generating;
  longint perf_window_start;
  longint perf_window_end;
  int     perf_spans[$];
  longint perf_offered_flits;
  longint perf_window_flits;
  string  perf_late_text[$];

  // 16 beats of the initiator's width become this many 17-flit packets
  function automatic int perf_pieces(int node);
    int bytes;
    bytes = port_bytes(Cfg.InitWidth[node]);
    return bytes > Cfg.FlitWidth / 8 ? bytes / (Cfg.FlitWidth / 8) : 1;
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

  // Each transaction offers 18 flits per piece, request and response together
  always @(posedge clk) begin
    if (perf_generating) begin
      for (int node = 0; node < Nodes; node++) begin
        if ($urandom_range(18 * 1000 * perf_pieces(node) - 1) >= PerfLoadPermille) continue;
        if ($urandom_range(1)) write_queue[node].push_back(perf_txn(node, 1));
        else read_queue[node].push_back(perf_txn(node, 0));
        perf_offered_flits += 18 * perf_pieces(node);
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

  // Plain map, fast subordinates and managers, anchoring on every port, then the window
  task automatic run_perf();
    int warmup;
    int window;
    int on_time;
    int histogram[int];
    real share;
    real accepted;

    if (!$value$plusargs("warmup=%d", warmup)) warmup = 1000;
    if (!$value$plusargs("window=%d", window)) window = 3000;
    if (Cfg.LinkStages != 0) fail("the link attribution assumes routers joined without link stages");
    program_plain_map();
    for (int node = 0; node < Nodes; node++) apb_write('h200 + 4 * node, 'h1F);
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

    perf_attrib = new(Cfg.MeshX, Cfg.MeshY, Cfg.VcDepth);
    perf_offered_flits = 0;
    perf_window_flits = 0;
    perf_window_start = mesh_cycle + warmup;
    perf_window_end = perf_window_start + window;
    perf_watching = 1;
    perf_generating = 1;
    while (mesh_cycle < perf_window_end) @(posedge clk);
    perf_generating = 0;
    wait_idle(target_name);
    perf_watching = 0;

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

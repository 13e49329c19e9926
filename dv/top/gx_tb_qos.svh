// Critical class tests: latency bound, preemption, regulator settings and latency capture

  import "DPI-C" function void gx_bound_init(input int x, input int y, input int flit_bits,
                                             input int link_stages, input int ret_id_share,
                                             input int crit_read_queue,
                                             input int write_stage_crit,
                                             input int crit_response_slots);
  import "DPI-C" function void gx_bound_set_regulator(input int node, input int rate,
                                                      input int depth);
  import "DPI-C" function void gx_bound_set_target(input int node, input int port_bits,
                                                   input int ar_wait, input int aw_wait,
                                                   input int w_wait, input int read_time,
                                                   input int write_time);
  import "DPI-C" function int gx_bound_add_flow(input int initiator, input int target,
                                                input int write, input int beats_min,
                                                input int beats_max);
  import "DPI-C" function int gx_bound_solve();
  import "DPI-C" function string gx_bound_message();
  import "DPI-C" function int gx_bound_of(input int source, input int destination, input int msg);
  import "DPI-C" function int gx_bound_record(input int source, input int destination,
                                              input int msg, input int latency);
  import "DPI-C" function int gx_bound_flows();
  import "DPI-C" function string gx_bound_flow_text(input int flow);
  import "DPI-C" function string gx_bound_target_text(input int node);
  import "DPI-C" function string gx_bound_summary();
  import "DPI-C" function int gx_bound_read_wait(input int node);
  import "DPI-C" function int gx_bound_write_time(input int node);

  // Target capacities of the build. The critical response staging share is fixed by the
  // architecture, and up to three beats read out of the write staging wait in the port's W
  // output register.
  localparam int CritReadQueue = Cfg.CritReadQueue;
  localparam int CritResponseSlots = 16;
  localparam int WOutputBeats = 3;

  localparam int QosClasses = 2;  // 0 critical, 1 bulk, as LAT_CRIT and LAT_BULK

  typedef struct {
    bit open;
    int source;
    int msg;
    bit crit;
    int timestamp;
    int flits;
  } qos_packet_t;

  typedef struct {
    longint cycle;
    int     latency;
    int     source;
    bit     response;
  } qos_event_t;

  // Packets at the mesh's local ports, in the testbench's own cycle count
  bit          qos_running = 0;
  longint      qos_cycle;
  int          qos_offset;
  bit          qos_calibrating;
  int          qos_calibrated;
  qos_packet_t qos_open[gx_tb_pkg::MaxNodes][NumVcs];
  longint      qos_packets;
  longint      qos_crit_packets;
  bit          qos_check_bound;
  int          qos_zero_load_check;
  int          qos_over_bound;

  // Expected capture registers per node and class
  int          lat_worst[gx_tb_pkg::MaxNodes][QosClasses];
  int          lat_source[gx_tb_pkg::MaxNodes][QosClasses];
  bit          lat_response[gx_tb_pkg::MaxNodes][QosClasses];
  bit          lat_valid[gx_tb_pkg::MaxNodes][QosClasses];
  bit          lat_logging[gx_tb_pkg::MaxNodes];
  qos_event_t  lat_events[gx_tb_pkg::MaxNodes][QosClasses][$];
  int          lat_compares;
  int          lat_clears;

  // Critical flits sent between two data flits of one bulk packet, on a mesh link and on the
  // injection link
  bit          bulk_middle[gx_tb_pkg::MaxNodes][NumPorts + 1][2];
  bit          crit_between[gx_tb_pkg::MaxNodes][NumPorts + 1][2];
  int          preempt_mesh;
  int          preempt_inject;

  // Mesh cycle in which each critical write or read request left the mesh, per target, and the
  // beats of the critical writes
  longint      crit_write_ejected[gx_tb_pkg::MaxNodes][$];
  longint      crit_read_ejected[gx_tb_pkg::MaxNodes][$];
  longint      crit_write_beats_in[gx_tb_pkg::MaxNodes];

  function automatic int node_of(int x, int y);
    return y * Cfg.MeshX + x;
  endfunction

  function automatic void lat_reset();
    for (int node = 0; node < gx_tb_pkg::MaxNodes; node++) begin
      for (int cls = 0; cls < QosClasses; cls++) begin
        lat_worst[node][cls] = 0;
        lat_source[node][cls] = 0;
        lat_response[node][cls] = 0;
        lat_valid[node][cls] = 0;
        lat_events[node][cls].delete();
      end
      lat_logging[node] = 0;
    end
  endfunction

  // One packet's tail has left router `node` on the local output
  function automatic void qos_packet_done(int node, qos_packet_t packet, longint cycle);
    int hops;
    int zero_load;
    int latency;
    int cls;
    int margin;
    hops = gx_model_hops(packet.source, node);
    zero_load = 2 * hops + packet.flits + 1;
    latency = int'((cycle - longint'(qos_offset) - longint'(packet.timestamp)) & 64'hFFFF);

    // The first packet of the calibration sets the offset of our count, the second must agree
    if (qos_calibrating && qos_calibrated == 0) begin
      qos_offset = int'((cycle - longint'(packet.timestamp) - longint'(zero_load)) & 64'hFFFF);
      qos_calibrated = 1;
      latency = zero_load;
    end else if (qos_calibrating) begin
      $display("calibration: a lone %0d-flit packet from node %0d to node %0d took %0d cycles, the zero-load latency is %0d",
               packet.flits, packet.source, node, latency, zero_load);
      if (latency != zero_load && qos_zero_load_check) begin
        late_fail("zero load", $sformatf("calibration: a lone %0d-flit packet from node %0d to node %0d took %0d cycles, not the zero-load %0d",
                                         packet.flits, packet.source, node, latency, zero_load));
      end
      qos_calibrated++;
    end else if (qos_calibrated == 0) begin
      fail("latency monitor: a packet left the mesh before the calibration");
    end
    if (latency < zero_load) begin
      late_fail("below zero load", $sformatf("node %0d: packet from node %0d (msg %0d, %0d flits) took %0d cycles, below the zero-load %0d",
                     node, packet.source, packet.msg, packet.flits, latency, zero_load));
    end

    token_ejected(node, packet, cycle - longint'(latency));

    qos_packets++;
    if (packet.crit && packet.msg == 1) begin
      crit_write_ejected[node].push_back(mesh_cycle);
      crit_write_beats_in[node] += packet.flits - 1;
    end
    if (packet.crit && packet.msg == 0) crit_read_ejected[node].push_back(mesh_cycle);
    cls = packet.crit ? 0 : 1;
    if (packet.crit) qos_crit_packets++;
    if (!lat_valid[node][cls] || latency > lat_worst[node][cls]) begin
      lat_worst[node][cls] = latency;
      lat_source[node][cls] = packet.source;
      lat_response[node][cls] = packet.msg >= 2;
      lat_valid[node][cls] = 1;
    end
    if (lat_logging[node]) begin
      lat_events[node][cls].push_back('{cycle: cycle, latency: latency, source: packet.source,
                                        response: packet.msg >= 2});
    end

    if (qos_check_bound && packet.crit) begin
      margin = gx_bound_record(packet.source, node, packet.msg, latency);
      if (margin == 32'h8000_0000) begin
        fail($sformatf("bound: critical msg %0d from node %0d to node %0d belongs to no declared flow",
                       packet.msg, packet.source, node));
      end
      if (margin < 0) begin
        qos_over_bound++;
        late_fail("bound", $sformatf("bound: critical msg %0d from node %0d to node %0d took %0d cycles, %0d over its bound of %0d",
                                     packet.msg, packet.source, node, latency, -margin,
                                     gx_bound_of(packet.source, node, packet.msg)));
      end
    end
  endfunction

  function automatic void qos_link(int node, int link, gx_flit_ctl_t ctl);
    int bulk;
    if (!ctl.valid) return;
    if (gx_vc_is_crit(ctl.vc)) begin
      for (int index = 0; index < 2; index++) begin
        if (bulk_middle[node][link][index]) crit_between[node][link][index] = 1;
      end
      return;
    end
    bulk = int'(gx_bulk_index(ctl.vc));
    if (!ctl.head && crit_between[node][link][bulk]) begin
      if (link == NumPorts) preempt_inject++;
      else preempt_mesh++;
    end
    crit_between[node][link][bulk] = 0;
    bulk_middle[node][link][bulk] = !ctl.head && !ctl.tail;
  endfunction

  function automatic void qos_sample(longint cycle);
    for (int node = 0; node < Nodes; node++) begin
      gx_flit_ctl_t ctl;
      int vc;
      ctl = dut.u_mesh.ej_ctl[node];
      if (ctl.valid) begin
        vc = int'(ctl.vc);
        if (ctl.head) begin
          gx_head_t head;
          head = gx_head_t'(dut.u_mesh.ej_payload[node][HeadWidth-1:0]);
          if (qos_open[node][vc].open) fail($sformatf("node %0d vc %0d: head ejected inside a packet", node, vc));
          if (head.crit != gx_vc_is_crit(ctl.vc)) begin
            fail($sformatf("node %0d: head of class %0b ejected on vc %0d", node, head.crit, vc));
          end
          qos_open[node][vc] = '{open: 1, source: node_of(int'(head.src_x), int'(head.src_y)),
                                 msg: int'(head.msg), crit: head.crit,
                                 timestamp: int'(head.timestamp), flits: 0};
        end
        if (!qos_open[node][vc].open) fail($sformatf("node %0d vc %0d: data flit ejected outside a packet", node, vc));
        qos_open[node][vc].flits++;
        if (ctl.tail) begin
          qos_packet_done(node, qos_open[node][vc], cycle);
          qos_open[node][vc].open = 0;
        end
      end
      qos_link(node, NumPorts, dut.u_mesh.inj_ctl[node]);
      for (int port = 0; port < NumPorts - 1; port++) qos_link(node, port, dut.u_mesh.link_sent_ctl[node][port]);
    end
    token_sample(cycle);
  endfunction

  task automatic qos_monitor();
    /*verilator no_inline_task*/
    forever begin
      @(posedge clk);
      qos_cycle++;
      if (rst_n) qos_sample(qos_cycle);
    end
  endtask

  // Started once, as a grandchild of the main process like the settings watcher
  task automatic qos_start();
    qos_cycle = 0;
    qos_offset = 0;
    qos_calibrating = 0;
    qos_calibrated = 0;
    qos_packets = 0;
    qos_crit_packets = 0;
    qos_check_bound = 0;
    qos_over_bound = 0;
    if (!$value$plusargs("zero_load_check=%d", qos_zero_load_check)) qos_zero_load_check = 0;
    lat_compares = 0;
    lat_clears = 0;
    preempt_mesh = 0;
    preempt_inject = 0;
    lat_reset();
    for (int node = 0; node < gx_tb_pkg::MaxNodes; node++) begin
      crit_write_ejected[node].delete();
      crit_read_ejected[node].delete();
      crit_write_beats_in[node] = 0;
      for (int vc = 0; vc < NumVcs; vc++) qos_open[node][vc].open = 0;
      for (int link = 0; link <= NumPorts; link++) begin
        bulk_middle[node][link] = '{0, 0};
        crit_between[node][link] = '{0, 0};
      end
    end
    if (!qos_running) begin
      qos_running = 1;
      fork
        fork
          qos_monitor();
        join_none
      join
    end
  endtask

  // One bulk read alone in the mesh: its request sets the offset between our cycle count and the
  // timestamps, and its response must then show exactly the zero-load latency
  task automatic qos_calibrate();
    /*verilator no_inline_task*/
    gx_txn_t txn;
    int source;
    int target;
    source = 0;
    target = Nodes - 1;
    wait_idle("before the calibration");
    txn = make_burst(source, Nodes, 0, mapped_pages[target][0], port_bytes(Cfg.InitWidth[source]),
                     id_map[source][0]);
    txn.burst = BurstIncr;
    txn.len = 0;
    txn.lock = 0;
    txn.qos = 0;
    txn.addr = txn.addr & ~longint'('hFF);
    qos_calibrating = 1;
    read_queue[source].push_back(txn);
    wait_idle("calibration");
    qos_calibrating = 0;
    if (qos_calibrated != 2) fail($sformatf("calibration saw %0d packets, expected 2", qos_calibrated));
    $display("latency monitor: timestamps run %0d cycles behind the testbench count", qos_offset);
  endtask

  // Latency capture registers

  task automatic lat_read(int node, int cls, output int data);
    /*verilator no_inline_task*/
    bit slverr;
    int waits;
    apb_access(0, 'h400 + 8 * node + 4 * cls, $urandom(), 0, data, slverr, waits);
    if (slverr) fail($sformatf("LAT register of node %0d class %0d: PSLVERR", node, cls));
  endtask

  function automatic int lat_expected(int node, int cls);
    if (!lat_valid[node][cls]) return 0;
    return int'(32'h8000_0000 | (lat_response[node][cls] << 20) | (lat_source[node][cls] << 16)
                | (lat_worst[node][cls] & 'hFFFF));
  endfunction

  // At an idle mesh every register must equal our own worst packet
  task automatic lat_compare(string phase);
    /*verilator no_inline_task*/
    for (int node = 0; node < Nodes; node++) begin
      for (int cls = 0; cls < QosClasses; cls++) begin
        int data;
        lat_read(node, cls, data);
        lat_compares++;
        if (data != lat_expected(node, cls)) begin
          fail($sformatf("%s: %s(%0d) reads 0x%08x, expected 0x%08x (worst %0d cycles from node %0d, %s)",
                         phase, cls ? "LAT_BULK" : "LAT_CRIT", node, data, lat_expected(node, cls),
                         lat_worst[node][cls], lat_source[node][cls],
                         lat_response[node][cls] ? "response" : "request"));
        end
      end
    end
  endtask

  task automatic lat_clear(int node, int cls);
    /*verilator no_inline_task*/
    apb_write('h400 + 8 * node + 4 * cls, $urandom(), 15);
    lat_worst[node][cls] = 0;
    lat_source[node][cls] = 0;
    lat_response[node][cls] = 0;
    lat_valid[node][cls] = 0;
    lat_clears++;
  endtask

  // Worst logged packet of a class ejected in cycles [from, to)
  function automatic bit lat_worst_between(int node, int cls, longint from, longint to,
                                           output qos_event_t worst);
    bit valid;
    valid = 0;
    foreach (lat_events[node][cls][i]) begin
      if (lat_events[node][cls][i].cycle < from || lat_events[node][cls][i].cycle >= to) continue;
      if (!valid || lat_events[node][cls][i].latency > worst.latency) begin
        worst = lat_events[node][cls][i];
        valid = 1;
      end
    end
    return valid;
  endfunction

  // A clear keeps the packets whose tail is ejected from its first access cycle on, and a read
  // returns those ejected before its setup cycle. A tail is ejected in the cycle in which the
  // mesh's local output carries it. Our count names a cycle by the edge that ends it, so a setup
  // phase driven at edge S is cycle S + 1 and its first access cycle is S + 2.
  task automatic lat_clear_in_traffic(int node);
    /*verilator no_inline_task*/
    longint shift;
    longint kept_from[QosClasses];
    longint read_setup[QosClasses];
    int data[QosClasses];
    qos_event_t worst;
    bit valid;
    int expected;

    // Both counts step at every edge, so their difference is fixed
    @(negedge clk);
    shift = qos_cycle - mesh_cycle;

    lat_logging[node] = 1;
    for (int cls = 0; cls < QosClasses; cls++) lat_events[node][cls].delete();
    for (int cls = 0; cls < QosClasses; cls++) begin
      apb_write('h400 + 8 * node + 4 * cls, $urandom(), 15);
      kept_from[cls] = apb_setup_cycle + shift + 2;
    end
    repeat ($urandom_range(400, 100)) @(posedge clk);
    for (int cls = 0; cls < QosClasses; cls++) begin
      lat_read(node, cls, data[cls]);
      read_setup[cls] = apb_setup_cycle + shift + 1;
    end
    lat_logging[node] = 0;

    for (int cls = 0; cls < QosClasses; cls++) begin
      valid = lat_worst_between(node, cls, kept_from[cls], read_setup[cls], worst);
      expected = !valid ? 0 : int'(32'h8000_0000 | (worst.response << 20) | (worst.source << 16)
                                   | (worst.latency & 'hFFFF));
      if (data[cls] != expected) begin
        $display("%s(%0d): clear's first access cycle %0d, read's setup cycle %0d; packets logged:",
                 cls ? "LAT_BULK" : "LAT_CRIT", node, kept_from[cls], read_setup[cls]);
        for (int i = 0; i < lat_events[node][cls].size(); i++) begin
          $display("  tail ejected in cycle %0d: %0d cycles from node %0d, %s",
                   lat_events[node][cls][i].cycle, lat_events[node][cls][i].latency,
                   lat_events[node][cls][i].source,
                   lat_events[node][cls][i].response ? "response" : "request");
        end
        fail($sformatf("%s(%0d) cleared under traffic reads 0x%08x, expected 0x%08x, the worst packet ejected from cycle %0d up to cycle %0d",
                       cls ? "LAT_BULK" : "LAT_CRIT", node, data[cls], expected, kept_from[cls],
                       read_setup[cls] - 1));
      end

      // Packets after the read's setup cycle are captured later
      valid = lat_worst_between(node, cls, kept_from[cls], qos_cycle + 1, worst);
      lat_worst[node][cls] = valid ? worst.latency : 0;
      lat_source[node][cls] = valid ? worst.source : 0;
      lat_response[node][cls] = valid ? worst.response : 0;
      lat_valid[node][cls] = valid;
      lat_clears++;
    end
  endtask

  // Regulator settings, mirrored in the bound inputs
  task automatic set_regulator(int node, int thresh, int rate, int depth);
    /*verilator no_inline_task*/
    apb_write('h300 + 8 * node, thresh);
    apb_write('h304 + 8 * node, (depth << 16) | rate);
    gx_bound_set_regulator(node, rate, depth);
  endtask

  function automatic int flit_size();
    return $clog2(Cfg.FlitWidth / 8);
  endfunction

  // An aligned INCR burst of `beats` network beats in one piece
  function automatic gx_txn_t piece_txn(int node, int target, bit write, int beats, int qos,
                                        int id_index);
    gx_txn_t txn;
    int z;
    txn = make_burst(node, Nodes, write, mapped_pages[target][$urandom_range(15)],
                     port_bytes(Cfg.InitWidth[node]), id_map[node][id_index]);
    txn.burst = BurstIncr;
    txn.size = Cfg.InitWidth[node] + 3 < flit_size() ? Cfg.InitWidth[node] + 3 : flit_size();
    z = 1 << txn.size;
    txn.len = beats - 1;
    txn.addr = (txn.addr & ~longint'('hFFF)) + longint'($urandom_range(4096 / (16 * z) - 1) * 16 * z);
    txn.lock = 0;
    txn.qos = 4'(qos);
    txn.strobe_mode = 0;
    return txn;
  endfunction

  // Bound inputs from the build's own capacities. The plusargs give the model other target
  // capacities than the package has, to try sizes before the target is built with them. The
  // log then says so, because the bound only holds for a target that has those capacities.
  function automatic void bound_init();
    int read_queue = CritReadQueue;
    int write_stage = Cfg.WrStageCrit;
    int response_slots = CritResponseSlots;
    bit forced = 0;

    if ($value$plusargs("bound_read_queue=%d", read_queue)) forced = 1;
    if ($value$plusargs("bound_write_stage=%d", write_stage)) forced = 1;
    if ($value$plusargs("bound_response_slots=%d", response_slots)) forced = 1;
    if (forced) begin
      $display("bound: model capacities forced to a critical read queue of %0d, %0d critical write staging slots and %0d critical response staging slots (package: %0d, %0d, %0d)",
               read_queue, write_stage, response_slots, CritReadQueue, Cfg.WrStageCrit, CritResponseSlots);
    end
    gx_bound_init(Cfg.MeshX, Cfg.MeshY, Cfg.FlitWidth, Cfg.LinkStages, Cfg.RetIdShare,
                  read_queue, write_stage, response_slots);
  endfunction

  // The bound run: regulated critical initiators send short reads and writes to every DDR-port
  // target while every other initiator saturates one of those targets with 17-flit reads and writes

  task automatic run_bound();
    /*verilator no_inline_task*/
    int pool[$];
    int critical[$];
    int ports[$];
    int crit_count;
    int rate;
    int beats_min;
    int beats_max;
    int crit_out;
    int packet_goal;
    int crit_goal;
    int result;
    longint start;
    bit is_critical[gx_tb_pkg::MaxNodes];

    if (!$value$plusargs("packets=%d", packet_goal)) packet_goal = 100000;
    if (!$value$plusargs("crit_goal=%d", crit_goal)) crit_goal = 0;
    if (!$value$plusargs("rate=%d", rate)) rate = 16;
    if (!$value$plusargs("beats_min=%d", beats_min)) beats_min = 1;
    if (!$value$plusargs("beats_max=%d", beats_max)) beats_max = 4;
    if (!$value$plusargs("crit_out=%d", crit_out)) crit_out = 4;

    // In the large build the critical initiators are the narrow ports, in the SoC the safety
    // island (node 0, 64 bits on its own clock), the vehicle network gateway (12, 64 bits), the
    // control master of the image pipeline (1, 128 bits) and a real-time core of the CPU clusters
    // (13, 128 bits). They make short accesses with deadlines, and every 256- and 512-bit node
    // stays bulk, so every bulk packet carries 16 beats.
    if (Nodes == 16) begin
      ports = '{5, 7, 8, 10};
      pool = '{0, 12, 1, 13, 2, 15};
    end else begin
      ports = '{1};
      pool = '{2, 3};
    end
    if (!$value$plusargs("crit_nodes=%d", crit_count)) crit_count = pool.size() < 4 ? pool.size() : 4;
    if (crit_count < 1 || crit_count > pool.size()) fail($sformatf("bound: %0d critical initiators, at most %0d", crit_count, pool.size()));
    for (int k = 0; k < crit_count; k++) critical.push_back(pool[k]);

    // Packing can merge the beats of a narrow manager, so its pieces have 1 to beats_max network beats
    foreach (critical[k]) begin
      if (port_bytes(Cfg.InitWidth[critical[k]]) * 8 < Cfg.FlitWidth && beats_min != 1) begin
        fail($sformatf("bound: critical initiator %0d is narrower than the flit, so its pieces can have 1 network beat", critical[k]));
      end
    end
    program_plain_map();
    qos_start();
    qos_calibrate();

    // Subordinates keep to the figures that the bound assumes
    bound_init();
    for (int node = 0; node < Nodes; node++) begin
      is_critical[node] = 0;
      ready_limit[node] = 3;
      read_time_limit[node] = 200;
      write_time_limit[node] = 120;
      gx_bound_set_target(node, port_bytes(Cfg.TgtWidth[node]) * 8, 3, 3, 3, 200, 120);
    end
    crit_first = 1;
    r_gap_pct = 0;
    interleave_pct = 0;
    latency_min = 10;
    error_pct = 0;
    exokay_pct = 0;
    ar_ready_pct = 80;
    aw_ready_pct = 80;
    w_ready_pct = 90;
    latency_max = 40;
    request_gap_pct = 0;

    foreach (critical[k]) begin
      is_critical[critical[k]] = 1;
      set_regulator(critical[k], 8, rate, 18);
      foreach (ports[t]) begin
        void'(gx_bound_add_flow(critical[k], ports[t], 0, beats_min, beats_max));
        void'(gx_bound_add_flow(critical[k], ports[t], 1, beats_min, beats_max));
      end
    end

    // Without a bound the run still goes on, so that the latencies are measured, and fails at the end
    result = gx_bound_solve();
    foreach (ports[t]) $display("  %s", gx_bound_target_text(ports[t]));
    if (result != 0) late_fail("no bound", $sformatf("bound: the setting has no bound: %s", gx_bound_message()));
    $display("bound: %s; DDR-port targets %p, critical initiators %p at rate %0d/1024 and depth 18, reads and writes of %0d to %0d beats to every DDR-port target",
             gx_bound_message(), ports, critical, rate, beats_min, beats_max);
    for (int flow = 0; flow < gx_bound_flows(); flow++) $display("  %s", gx_bound_flow_text(flow));

    // Traffic until both goals, every queue topped up each cycle
    qos_check_bound = 1;
    start = qos_packets;
    while (qos_packets - start < packet_goal || qos_crit_packets < crit_goal) begin
      @(posedge clk);
      if (mesh_cycle % 20000 == 0) begin
        $display("bound run: %0d packets, %0d critical, at mesh cycle %0d", qos_packets - start,
                 qos_crit_packets, mesh_cycle);
        gx_model_collect();
      end
      if (mesh_cycle % 200000 == 0) begin
        for (int flow = 0; flow < gx_bound_flows(); flow++) $display("  %s", gx_bound_flow_text(flow));
      end
      for (int node = 0; node < Nodes; node++) begin
        // One critical piece waits for tokens at a time, with a few in flight, so the run drains
        if (is_critical[node]) begin
          if (gx_model_outstanding(node) < crit_out && read_queue[node].size() == 0 && write_queue[node].size() == 0) begin
            int pick;
            int write;
            pick = $urandom_range(ports.size() - 1);
            write = $urandom_range(1);
            if (write) write_queue[node].push_back(piece_txn(node, ports[pick], 1, $urandom_range(beats_max, beats_min), 15, 2 + 2 * pick + 1));
            else read_queue[node].push_back(piece_txn(node, ports[pick], 0, $urandom_range(beats_max, beats_min), 15, 2 + 2 * pick));
          end
        end else begin
          if (read_queue[node].size() < 2) read_queue[node].push_back(piece_txn(node, ports[node % ports.size()], 0, 16, 0, 0));
          if (write_queue[node].size() < 2) write_queue[node].push_back(piece_txn(node, ports[node % ports.size()], 1, 16, 0, 0));
        end
      end
    end
    for (int node = 0; node < Nodes; node++) begin
      read_queue[node].delete();
      write_queue[node].delete();
    end
    wait_idle("bound run");
    qos_check_bound = 0;

    $display("bound run: %0d packets, %0d of them critical, in %0d mesh cycles", qos_packets - start,
             qos_crit_packets, mesh_cycle);
    for (int flow = 0; flow < gx_bound_flows(); flow++) $display("  %s", gx_bound_flow_text(flow));
    $display("bound run: %s", gx_bound_summary());
    if (qos_over_bound != 0) fail($sformatf("bound: %0d critical packets over their flow's bound", qos_over_bound));
    if (qos_crit_packets == 0) fail("bound: no critical packet was measured");
    if (qos_crit_packets < crit_goal) fail($sformatf("bound: %0d critical packets, fewer than the %0d asked for", qos_crit_packets, crit_goal));
    lat_compare("bound run");
  endtask

  // Critical flits between the data flits of bulk writes, on an injection link and a mesh link
  task automatic run_preempt();
    /*verilator no_inline_task*/
    int source;
    int neighbour;
    int far;
    int near;
    program_plain_map();
    qos_start();
    qos_calibrate();
    source = 1;
    neighbour = 0;
    near = 2;
    far = Cfg.MeshX - 1;
    if (far == near || far == source) far = near;
    set_regulator(source, 8, 1024, 18);
    set_regulator(neighbour, 8, 1024, 18);
    request_gap_pct = 0;
    $display("preemption: node %0d writes bulk to target %0d and reads critical from target %0d, node %0d reads critical from target %0d",
             source, far, near, neighbour, near);
    for (int round = 0; round < rounds; round++) begin
      for (int index = 0; index < txns_per_node; index++) begin
        write_queue[source].push_back(piece_txn(source, far, 1, 16, 0, 0));
        read_queue[source].push_back(piece_txn(source, near, 0, 1 + $urandom_range(3), 15, 1));
        read_queue[neighbour].push_back(piece_txn(neighbour, near, 0, 1 + $urandom_range(3), 15, 1));
        if (index % 4 == 0) write_queue[neighbour].push_back(piece_txn(neighbour, far, 1, 16, 0, 0));
      end
      wait_idle($sformatf("preemption round %0d", round));
    end
    $display("preemption: %0d critical flits between two data flits of a bulk packet on mesh links, %0d on injection links",
             preempt_mesh, preempt_inject);
    if (preempt_mesh == 0 || preempt_inject == 0) fail("preemption: a critical flit never passed between the data flits of a bulk packet on both kinds of link");
    lat_compare("preemption");
  endtask

  // The design review's R7: a zero rate, then a depth of one, while critical packets wait
  task automatic run_rate_zero();
    /*verilator no_inline_task*/
    int source;
    int target;
    int done;
    longint written;
    longint elapsed;
    program_plain_map();
    qos_start();
    qos_calibrate();
    source = Nodes - 1;
    target = 0;
    request_gap_pct = 0;

    // Six writes of 18 flits with the slowest rate: one leaves, five wait for tokens
    set_regulator(source, 8, 1, 18);
    done = writes_done[source];
    for (int index = 0; index < 6; index++) write_queue[source].push_back(piece_txn(source, target, 1, 16, 15, 0));
    repeat (1500) @(posedge clk);
    if (writes_done[source] - done > 1) fail($sformatf("rate 1/1024: %0d of 6 critical writes done after 1500 cycles, at most 1 has tokens",
                                                       writes_done[source] - done));
    $display("rate zero: %0d of 6 critical writes done, the rest wait for tokens", writes_done[source] - done);
    apb_write('h304 + 8 * source, 18 << 16);
    written = mesh_cycle;
    while (writes_done[source] - done < 6) begin
      @(posedge clk);
      if (mesh_cycle - written > 3000) fail("rate zero: the waiting critical writes were not released");
    end
    $display("rate zero: the waiting writes completed %0d cycles after the write", mesh_cycle - written);
    wait_idle("rate zero");

    // Four more wait at 1/1024, then a depth of one (acting as 18) and a rate of 1/16 flit
    set_regulator(source, 8, 1, 18);
    done = writes_done[source];
    for (int index = 0; index < 4; index++) write_queue[source].push_back(piece_txn(source, target, 1, 16, 15, 0));
    repeat (1500) @(posedge clk);
    if (writes_done[source] - done > 1) fail($sformatf("rate 1/1024: %0d of 4 critical writes done after 1500 cycles",
                                                       writes_done[source] - done));
    apb_write('h304 + 8 * source, (1 << 16) | 64);
    written = mesh_cycle;
    while (writes_done[source] - done < 4) begin
      @(posedge clk);
      if (mesh_cycle - written > 8000) fail("depth one: the waiting critical writes never got their 18 tokens");
    end
    elapsed = mesh_cycle - written;
    $display("depth one: the waiting writes completed %0d cycles after the write", elapsed);

    // At least three charges of 18 flits at 1/16 flit a cycle follow the write
    if (elapsed < 3 * 18 * 16 - 16) fail($sformatf("depth one: done after %0d cycles, the bucket allows no less than %0d",
                                                   elapsed, 3 * 18 * 16 - 16));
    wait_idle("depth one");
    lat_compare("rate zero");
  endtask

  // Random traffic of both classes with random regulators, errors and backpressure, the capture
  // registers checked at every idle point and cleared, some of them under traffic
  task automatic run_qos_random();
    /*verilator no_inline_task*/
    int data;
    program_plain_map();
    qos_start();
    lat_compare("after reset");
    qos_calibrate();
    program_random_map();
    for (int node = 0; node < Nodes; node++) begin
      for (int cls = 0; cls < QosClasses; cls++) begin
        lat_read(node, cls, data);
        if (data != lat_expected(node, cls)) fail($sformatf("LAT register of node %0d after the calibration: 0x%08x", node, data));
      end
    end
    set_error_windows(15);
    exokay_pct = 2;
    qos_high_pct = 40;
    for (int round = 0; round < rounds; round++) begin
      for (int node = 0; node < Nodes; node++) begin
        int rate;
        case ($urandom_range(5))
          0: rate = 0;
          1: rate = $urandom_range(128, 32);
          2: rate = 1024 + $urandom_range(1023);
          default: rate = $urandom_range(1024, 64);
        endcase
        set_regulator(node, $urandom_range(12, 4), rate, $urandom_range(1) ? $urandom_range(17) : $urandom_range(1023));
      end
      randomize_anchoring();
      start_random(txns_per_node);
      repeat ($urandom_range(600, 200)) @(posedge clk);
      lat_clear_in_traffic($urandom_range(Nodes - 1));
      wait_idle($sformatf("mixed QoS round %0d", round));
      check_error_log($sformatf("mixed QoS round %0d", round));
      lat_compare($sformatf("mixed QoS round %0d", round));
      for (int node = 0; node < Nodes; node++) begin
        for (int cls = 0; cls < QosClasses; cls++) if ($urandom_range(1)) lat_clear(node, cls);
      end
      lat_compare($sformatf("mixed QoS round %0d after clears", round));
      program_random_map();
    end
    $display("mixed QoS: %0d packets, %0d critical; %0d capture registers compared, %0d clears",
             qos_packets, qos_crit_packets, lat_compares, lat_clears);
    if (qos_crit_packets == 0) fail("mixed QoS: no critical packet");
  endtask

  // The design review's R2: critical writes reach a target whose bulk write staging is full, with
  // more bulk writes queued on VC 1 and their tails still in the mesh. A critical write must
  // cross the mesh as if no bulk traffic were there, and its WLAST must follow its ejection
  // within S_w of the latency bound.
  task automatic run_crit_behind_bulk();
    /*verilator no_inline_task*/
    int target;
    int critical;
    int writers[$];
    int beats;
    int stall;
    int worst_wait;
    int worst_latency;
    int limit;
    int hops;
    int done;
    int behind;
    program_plain_map();
    qos_start();
    qos_calibrate();
    target = Nodes == 16 ? 5 : 1;
    critical = Nodes == 16 ? 9 : 3;
    writers = Nodes == 16 ? '{4, 6, 1, 13} : '{0, 2};
    beats = 4;
    ready_limit[target] = 3;
    aw_ready_pct = 30;
    w_ready_pct = 30;
    latency_min = 10;
    latency_max = 40;
    request_gap_pct = 0;
    set_regulator(critical, 8, 1024, 18);
    stall = 2 * (3 + 1) + (16 + beats) * 1 * (3 + 1) + 4;
    hops = gx_model_hops(critical, target);
    limit = 2 * hops + beats + 2 + hops + 2;
    worst_wait = 0;
    worst_latency = 0;
    behind = 0;
    if (Cfg.TgtWidth[target] != flit_size() - 3 || Cfg.TgtAsync[target]) fail("R2: the target must be a mesh-clock port at the flit width");

    for (int round = 0; round < rounds; round++) begin
      foreach (writers[i]) begin
        for (int index = 0; index < 6; index++) write_queue[writers[i]].push_back(piece_txn(writers[i], target, 1, 16, 0, 0));
      end
      repeat (400) @(posedge clk);
      for (int index = 0; index < 6; index++) begin
        done = writes_done[critical];
        write_queue[critical].push_back(piece_txn(critical, target, 1, beats, 15, 1));
        while (writes_done[critical] == done) @(posedge clk);
        repeat ($urandom_range(60, 20)) @(posedge clk);
      end
      wait_idle($sformatf("critical behind bulk round %0d", round));
    end

    // Every critical write, its ejection and its WLAST, in order
    if (crit_write_ejected[target].size() != crit_wlast_cycle[target].size()) begin
      fail($sformatf("R2: %0d critical writes ejected at target %0d and %0d critical WLAST handshakes",
                     crit_write_ejected[target].size(), target, crit_wlast_cycle[target].size()));
    end
    for (int i = 0; i < crit_write_ejected[target].size(); i++) begin
      int wait_cycles;
      wait_cycles = int'(crit_wlast_cycle[target][i] - crit_write_ejected[target][i]);
      if (wait_cycles > worst_wait) worst_wait = wait_cycles;

      // Longer than its own AW and beats at the stated stalls, so a bulk W burst went first
      if (wait_cycles > 2 * (3 + 1) + beats * (3 + 1) + 4) behind++;
      if (wait_cycles > stall) begin
        late_fail("R2", $sformatf("R2: critical write %0d at target %0d: WLAST %0d cycles after its ejection, S_w is %0d",
                                  i, target, wait_cycles, stall));
      end
    end
    if (lat_worst[target][0] > limit) begin
      late_fail("R2", $sformatf("R2: a critical write request took %0d cycles to target %0d, above %0d with no other critical traffic",
                                lat_worst[target][0], target, limit));
    end
    $display("R2: %0d critical writes at target %0d, %0d of them after a bulk W burst, worst network latency %0d (limit %0d), worst ejection to WLAST %0d cycles (S_w %0d)",
             crit_write_ejected[target].size(), target, behind, lat_worst[target][0], limit, worst_wait,
             stall);
    if (behind == 0) fail("R2: no critical write waited for a bulk W burst");
    lat_compare("critical behind bulk");
  endtask

  // Critical ARs presented and critical W beats taken at one target port, seen at the port
  int     crit_port;
  longint crit_ar_presented[$];
  longint crit_w_beats;
  longint crit_staged_most;

  task automatic crit_port_monitor();
    /*verilator no_inline_task*/
    bit ar_counted;
    bit aw_counted;
    bit aw_crit[$];
    ar_counted = 0;
    aw_counted = 0;
    forever begin
      @(posedge clk);
      if (tgt_req[crit_port].ar_valid && !ar_counted) begin
        if (int'(tgt_req[crit_port].ar.id) >= Cfg.RetIdShare) crit_ar_presented.push_back(mesh_cycle);
        ar_counted = 1;
      end
      if (tgt_req[crit_port].ar_valid && tgt_rsp[crit_port].ar_ready) ar_counted = 0;
      if (tgt_req[crit_port].aw_valid && !aw_counted) begin
        aw_crit.push_back(int'(tgt_req[crit_port].aw.id) >= Cfg.RetIdShare);
        aw_counted = 1;
      end
      if (tgt_req[crit_port].aw_valid && tgt_rsp[crit_port].aw_ready) aw_counted = 0;
      if (tgt_req[crit_port].w_valid && tgt_rsp[crit_port].w_ready) begin
        if (aw_crit.size() == 0) fail($sformatf("target %0d: W beat taken with no AW presented", crit_port));
        if (aw_crit[0]) crit_w_beats++;
        if (tgt_req[crit_port].w.last) void'(aw_crit.pop_front());
      end
    end
  endtask

  // Beats of critical writes that have left the mesh and not yet been taken on W. A write is
  // counted from its tail, so this never exceeds what the staging holds.
  task automatic crit_staging_monitor();
    /*verilator no_inline_task*/
    forever begin
      @(negedge clk);
      if (crit_write_beats_in[crit_port] - crit_w_beats > crit_staged_most) begin
        crit_staged_most = crit_write_beats_in[crit_port] - crit_w_beats;
      end
    end
  endtask

  function automatic void crit_bulk_top_up(int bulk[$], int target);
    foreach (bulk[k]) begin
      if (write_queue[bulk[k]].size() < 2) write_queue[bulk[k]].push_back(piece_txn(bulk[k], target, 1, 16, 0, 0));
    end
  endfunction

  // Critical writes of `beats` (0 for 1 to 4) from every writer and reads from the reader, with the
  // bulk writers kept busy at the same target until every critical transaction has completed
  task automatic crit_writes_round(int target, int writers[$], int reader, int bulk[$], int writes,
                                   int beats, int reads);
    /*verilator no_inline_task*/
    int writes_goal[$];
    int reads_goal;
    bit done;
    repeat (150) begin
      @(posedge clk);
      crit_bulk_top_up(bulk, target);
    end
    foreach (writers[k]) begin
      writes_goal.push_back(writes_done[writers[k]] + writes);
      for (int index = 0; index < writes; index++) begin
        write_queue[writers[k]].push_back(piece_txn(writers[k], target, 1, beats ? beats : $urandom_range(4, 1), 15, 1));
      end
    end
    reads_goal = reads_done[reader] + reads;
    for (int index = 0; index < reads; index++) begin
      read_queue[reader].push_back(piece_txn(reader, target, 0, $urandom_range(4, 1), 15, 1));
    end
    done = 0;
    while (!done) begin
      @(posedge clk);
      crit_bulk_top_up(bulk, target);
      done = reads_done[reader] >= reads_goal;
      foreach (writers[k]) done &= writes_done[writers[k]] >= writes_goal[k];
    end
    wait_idle($sformatf("critical writes at target %0d", target));
  endtask

  // Several critical writes at one target while WREADY holds every bulk W burst there at the
  // stated limit, with critical reads to the same target behind them on VC 0. Then the critical
  // write staging is offered more than it holds, and must fill and drain.
  task automatic run_crit_writes();
    /*verilator no_inline_task*/
    int target;
    int writers[$];
    int reader;
    int bulk[$];
    int rate;
    int per_round;
    int fill;
    int solved;
    int read_wait;
    int write_time;
    int worst_read;
    int worst_write;
    int behind;
    int overlap;
    longint staged_a;

    if (!$value$plusargs("rate=%d", rate)) rate = 8;
    if (!$value$plusargs("per_round=%d", per_round)) per_round = 12;
    if (Nodes == 16) begin
      target = 5;
      writers = '{2, 15};
      reader = 9;
      bulk = '{4, 6, 1, 13};
    end else begin
      target = 2;
      writers = '{3, 2};
      reader = 1;
      bulk = '{0, 1};
    end
    if (Cfg.TgtWidth[target] != flit_size() - 3 || Cfg.TgtAsync[target]) fail("critical writes: the target must be a mesh-clock port at the flit width");
    program_plain_map();
    qos_start();
    qos_calibrate();

    crit_port = target;
    crit_ar_presented.delete();
    crit_w_beats = 0;
    crit_staged_most = 0;
    fork
      fork
        crit_port_monitor();
        crit_staging_monitor();
      join_none
    join

    // The stated subordinate figures at the target, with WREADY low for 3 cycles on every beat
    ready_limit[target] = 3;
    read_time_limit[target] = 200;
    write_time_limit[target] = 120;
    gx_tb_stall_pkg::w_stall[target] = 1;
    crit_first = 1;
    ar_ready_pct = 30;
    aw_ready_pct = 30;
    r_gap_pct = 0;
    interleave_pct = 0;
    latency_min = 10;
    latency_max = 40;
    error_pct = 0;
    exokay_pct = 0;
    request_gap_pct = 0;
    max_writes_out = 64;
    max_reads_out = 32;

    bound_init();
    gx_bound_set_target(target, port_bytes(Cfg.TgtWidth[target]) * 8, 3, 3, 3, 200, 120);
    foreach (writers[k]) begin
      set_regulator(writers[k], 8, rate, 18);
      void'(gx_bound_add_flow(writers[k], target, 1, 1, 4));
    end
    set_regulator(reader, 8, rate, 18);
    void'(gx_bound_add_flow(reader, target, 0, 1, 4));
    solved = gx_bound_solve() == 0;
    $display("critical writes: %s", gx_bound_target_text(target));
    if (!solved) late_fail("no bound", $sformatf("critical writes: the setting has no bound: %s", gx_bound_message()));
    $display("critical writes: writers %p and reader %0d at rate %0d/1024 and depth 18 to target %0d, bulk writers %p: %s",
             writers, reader, rate, target, bulk, gx_bound_message());
    read_wait = gx_bound_read_wait(target);
    write_time = gx_bound_write_time(target);

    // Within the bound's setting, every critical packet is checked against its flow's bound
    qos_check_bound = 1;
    for (int round = 0; round < rounds; round++) crit_writes_round(target, writers, reader, bulk, per_round, 0, per_round);
    qos_check_bound = 0;
    staged_a = crit_staged_most;
    for (int flow = 0; flow < gx_bound_flows(); flow++) $display("  %s", gx_bound_flow_text(flow));

    // Ejection to the port, in order, against the target terms of the bound
    if (crit_read_ejected[target].size() != crit_ar_presented.size()) begin
      fail($sformatf("critical writes: %0d critical reads left the mesh at target %0d and %0d critical ARs were presented",
                     crit_read_ejected[target].size(), target, crit_ar_presented.size()));
    end
    if (crit_write_ejected[target].size() != crit_wlast_cycle[target].size()) begin
      fail($sformatf("critical writes: %0d critical writes left the mesh at target %0d and %0d critical WLAST handshakes followed",
                     crit_write_ejected[target].size(), target, crit_wlast_cycle[target].size()));
    end
    worst_read = 0;
    foreach (crit_ar_presented[i]) begin
      int wait_cycles;
      wait_cycles = int'(crit_ar_presented[i] - crit_read_ejected[target][i]);
      if (wait_cycles > worst_read) worst_read = wait_cycles;
      if (solved && wait_cycles > read_wait) begin
        late_fail("read at port", $sformatf("critical writes: critical read %0d reached the port of target %0d %0d cycles after it left the mesh, Q_r is %0d",
                                            i, target, wait_cycles, read_wait));
      end
    end
    worst_write = 0;
    behind = 0;
    overlap = 0;
    for (int i = 0; i < crit_write_ejected[target].size(); i++) begin
      int wait_cycles;
      wait_cycles = int'(crit_wlast_cycle[target][i] - crit_write_ejected[target][i]);
      if (wait_cycles > worst_write) worst_write = wait_cycles;
      if (wait_cycles > 2 * (3 + 1) + 4 * (3 + 1) + 4) behind++;  // longer than its own AW and beats
      if (i > 0 && crit_write_ejected[target][i] < crit_wlast_cycle[target][i - 1]) overlap++;
      if (solved && wait_cycles > write_time) begin
        late_fail("write at port", $sformatf("critical writes: critical write %0d at target %0d took %0d cycles from leaving the mesh to WLAST, T_w is %0d",
                                             i, target, wait_cycles, write_time));
      end
    end
    $display("critical writes: %0d critical reads, worst %0d cycles from the mesh to ARVALID (Q_r %0d); %0d critical writes, worst %0d cycles from the mesh to WLAST (T_w %0d), %0d waited longer than their own AW and beats, %0d left the mesh before the previous one's WLAST; up to %0d beats staged",
             crit_ar_presented.size(), worst_read, read_wait, crit_write_ejected[target].size(), worst_write,
             write_time, behind, overlap, staged_a);
    if (behind == 0) fail("critical writes: no critical write waited longer than its own AW and beats");
    if (overlap == 0) fail("critical writes: no critical write left the mesh while an earlier one was still staged");
    if (qos_over_bound != 0) late_fail("over bound", $sformatf("critical writes: %0d critical packets over their flow's bound", qos_over_bound));

    // Four-beat writes from both writers at full rate, far more beats than the staging holds. The
    // staging must fill to within one piece of its size, never above it, and drain. Beats between
    // the mesh and the port also count those in the W output register.
    foreach (writers[k]) set_regulator(writers[k], 8, 1024, 18);
    set_regulator(reader, 8, 1024, 18);
    fill = (int'(Cfg.WrStageCrit) + 3) / 4 + 8;
    crit_staged_most = 0;
    crit_writes_round(target, writers, reader, bulk, fill, 4, 4);
    $display("critical writes: %0d four-beat writes offered to a critical write staging of %0d slots, up to %0d beats staged",
             fill * writers.size(), Cfg.WrStageCrit, crit_staged_most);
    if (crit_staged_most > longint'(Cfg.WrStageCrit + WOutputBeats)) begin
      late_fail("staging", $sformatf("critical writes: %0d critical write beats between the mesh and the port of target %0d, above its %0d slots and %0d W output beats",
                                     crit_staged_most, target, Cfg.WrStageCrit, WOutputBeats));
    end
    if (crit_staged_most < longint'(Cfg.WrStageCrit) - 3) begin
      late_fail("staging", $sformatf("critical writes: at most %0d critical write beats staged at target %0d, so four-beat writes never filled its %0d slots",
                                     crit_staged_most, target, Cfg.WrStageCrit));
    end
    gx_tb_stall_pkg::w_stall[target] = 0;
    lat_compare("critical writes");
  endtask

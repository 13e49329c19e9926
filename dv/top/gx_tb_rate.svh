// Read rate of one DDR-port target with several initiators reading it

  // Read path of every node, seen by the read rate test only
  logic [Nodes-1:0]       probe_read_front;
  logic [Nodes-1:0]       probe_table_ok;
  logic [Nodes-1:0]       probe_read_fits;
  logic [Nodes-1:0]       probe_read_go;
  logic [Nodes-1:0][15:0] probe_room;
  logic [Nodes-1:0]       probe_head_loaded;
  logic [Nodes-1:0]       probe_done_waiting;
  logic [Nodes-1:0]       probe_inj_valid;
  logic [Nodes-1:0]       probe_inj_ready;
  logic [Nodes-1:0]       probe_rob_room;
  int                     probe_rob_used[Nodes];
  logic [Nodes-1:0]       probe_head_credits;
  logic [Nodes-1:0]       probe_inj_head;

  for (genvar n = 0; n < Nodes; n++) begin : g_rate_probe
    assign probe_read_front[n]   = dut.g_tile[n].u_tile.u_target.u_req.is_read[0];
    assign probe_table_ok[n]     = dut.g_tile[n].u_tile.u_target.u_req.rd_lookup_ok[0];
    assign probe_read_fits[n]    = dut.g_tile[n].u_tile.u_target.u_req.read_fits[0];
    assign probe_read_go[n]      = dut.g_tile[n].u_tile.u_target.u_req.bulk_read_go;
    assign probe_room[n]         = 16'(dut.g_tile[n].u_tile.u_target.u_rsp.rd_room[0]);
    assign probe_head_loaded[n]  =
        dut.g_tile[n].u_tile.u_target.u_rsp.u_inject.g_stream[0].u_stream.head_valid_q;
    assign probe_done_waiting[n] = dut.g_tile[n].u_tile.u_target.u_rsp.rd_done_valid[0];
    assign probe_inj_valid[n]    = dut.g_tile[n].u_tile.tgt_inj_valid[1];
    assign probe_inj_ready[n]    = dut.g_tile[n].u_tile.tgt_inj_ready[1];
    assign probe_inj_head[n]     = dut.g_tile[n].u_tile.tgt_inj_ctl[1].head;
    assign probe_rob_room[n]     = dut.g_tile[n].u_tile.rd_room;
    assign probe_head_credits[n] = dut.g_tile[n].u_tile.u_local_link.credits_q[VcRespBulk] ==
        Cfg.VcDepth;
    assign probe_rob_used[n]     = Cfg.RobSlots - int'(dut.g_tile[n].u_tile.u_rob.slots_free);
  end

  // Counters, summed from the first sampled cycle: the target's first, then a set per reader
  typedef enum int {
    RateBeats,
    RateReadFront,
    RateTableWait,
    RateRoomWait,
    RateArRegWait,
    RatePortWait,
    RateRoomSum,
    RateAtPortSum,
    RateFlitSent,
    RateHeadWait,
    RateBuildWait,
    RateNoneDone,
    RateLinkWait,
    RateReadyLow,
    RateNoRequest,
    RateArTaken,
    RateCreditWait
  } rate_count_e;

  localparam int RateTargetCounts = int'(RateCreditWait) + 1;
  localparam int RateMaxReaders = 8;
  localparam int RatePerReader = 7;
  localparam int RateCounts = RateTargetCounts + RatePerReader * RateMaxReaders;

  // Per reader, at RateTargetCounts + RatePerReader * reader
  localparam int ReaderBeats = 0;
  localparam int ReaderBeatsOut = 1;
  localparam int ReaderArWait = 2;
  localparam int ReaderRobWait = 3;
  localparam int ReaderIdWait = 4;
  localparam int ReaderArIdle = 5;
  localparam int ReaderSlotsUsed = 6;

  typedef longint rate_sample_t[RateCounts];

  bit           rate_sampling = 0;
  rate_sample_t rate_samples[$];
  longint       rate_beat_cycles[$];

  function automatic int reader_count(int reader, int which);
    return RateTargetCounts + RatePerReader * reader + which;
  endfunction

  // Flit-width initiators, nearest to the target first, the target's own node left out
  function automatic void pick_readers(int target, output int readers[$]);
    readers.delete();
    for (int hops = 1; hops <= Cfg.MeshX + Cfg.MeshY; hops++) begin
      for (int node = 0; node < Nodes; node++) begin
        if (node == target || gx_model_hops(node, target) != hops) continue;
        if (port_bytes(Cfg.InitWidth[node]) == Cfg.FlitWidth / 8) readers.push_back(node);
      end
    end
  endfunction

  // One sample a mesh cycle, in the same-clock build where every port runs on it
  task automatic sample_read_rate(int target, int readers[$]);
    /*verilator no_inline_task*/
    rate_sample_t sum;
    int at_port;
    int first;
    foreach (sum[i]) sum[i] = 0;
    at_port = 0;
    forever begin
      @(posedge clk);
      if (!rate_sampling) continue;

      // Target port
      if (tgt_req[target].ar_valid && tgt_rsp[target].ar_ready) begin
        at_port++;
        sum[RateArTaken]++;
      end
      if (tgt_rsp[target].r_valid && tgt_req[target].r_ready) begin
        sum[RateBeats]++;
        rate_beat_cycles.push_back(rate_samples.size());
        if (tgt_rsp[target].r.last) at_port--;
      end
      sum[RateAtPortSum] += at_port;
      if (tgt_req[target].ar_valid && !tgt_rsp[target].ar_ready) sum[RatePortWait]++;
      if (!tgt_req[target].r_ready) sum[RateReadyLow]++;

      // Next bulk read at the target and what holds it
      first = probe_read_front[target];
      sum[RateReadFront] += first;
      if (!first) sum[RateNoRequest]++;
      else if (!probe_table_ok[target]) sum[RateTableWait]++;
      else if (!probe_read_fits[target]) sum[RateRoomWait]++;
      else if (!probe_read_go[target]) sum[RateArRegWait]++;
      sum[RateRoomSum] += probe_room[target];

      // Bulk response stream on the local link
      if (probe_inj_valid[target] && probe_inj_ready[target]) sum[RateFlitSent]++;
      else if (probe_inj_valid[target]) begin
        sum[RateLinkWait]++;
        if (probe_inj_head[target] && !probe_head_credits[target]) sum[RateCreditWait]++;
      end
      else if (probe_head_loaded[target]) sum[RateHeadWait]++;
      else if (probe_done_waiting[target]) sum[RateBuildWait]++;
      else sum[RateNoneDone]++;

      // Readers
      foreach (readers[i]) begin
        int node;
        node = readers[i];
        if (init_rsp[node].r_valid && init_req[node].r_ready) sum[reader_count(i, ReaderBeats)]++;
        if (!init_req[node].r_ready) sum[RateReadyLow]++;
        sum[reader_count(i, ReaderBeatsOut)] += read_beats_out[node];
        sum[reader_count(i, ReaderSlotsUsed)] += probe_rob_used[node];
        if (!init_req[node].ar_valid) begin
          sum[reader_count(i, ReaderArIdle)]++;
        end else if (!init_rsp[node].ar_ready) begin
          sum[reader_count(i, ReaderArWait)]++;
          if (!probe_rob_room[node]) sum[reader_count(i, ReaderRobWait)]++;
          else if (ids_out[node][0][0] >= Cfg.NumIds) sum[reader_count(i, ReaderIdWait)]++;
        end
      end
      rate_samples.push_back(sum);
    end
  endtask

  // Counter `which` summed over samples low + 1 to high
  function automatic longint rate_between(int which, int low, int high);
    return rate_samples[high][which] - rate_samples[low][which];
  endfunction

  task automatic run_read_rate();
    int target;
    int count;
    int latency;
    int readers[$];
    int low;
    int high;
    int fill;
    int last_ar;
    int cycles;
    int check;
    real rate;
    real link_share;
    real stream_busy;
    string names;
    string limit;
    longint reader_cycles;
    longint rob_waits;
    longint id_waits;
    if (!$value$plusargs("readers=%d", count)) count = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 100;
    if (!$value$plusargs("rate_target=%d", target)) target = 5;
    if (!$value$plusargs("check_rate=%d", check)) check = 0;
    if (target >= Nodes || port_bytes(Cfg.TgtWidth[target]) != Cfg.FlitWidth / 8
        || Cfg.InitAsync != '0 || Cfg.TgtAsync != '0) begin
      fail($sformatf("read rate: target %0d is not a flit-width port of a same-clock build", target));
    end
    pick_readers(target, readers);
    if (count < 1 || count > RateMaxReaders || count > readers.size()) begin
      fail($sformatf("read rate: %0d readers asked, %0d flit-width initiators available", count,
                     readers.size()));
    end
    readers = readers[0:count-1];
    names = "";
    foreach (readers[i]) names = {names, $sformatf("%s%0d", i == 0 ? "" : " ", readers[i])};

    program_plain_map();
    saturate_settings();
    latency_min = latency;
    latency_max = latency;
    start_monitors();
    rate_samples.delete();
    rate_beat_cycles.delete();
    fork
      begin
        fork
          sample_read_rate(target, readers);
        join_none
      end
    join

    // 16-beat reads at the flit width, the IDs in turn
    clear_counts();
    measuring = 1;
    rate_sampling = 1;
    foreach (readers[i]) begin
      for (int index = 0; index < txns_per_node; index++) begin
        gx_txn_t txn;
        txn = full_burst(readers[i], 0, target, index, 16 * Cfg.FlitWidth / 8);
        txn.id = id_map[readers[i]][index % Cfg.NumIds];
        read_queue[readers[i]].push_back(txn);
      end
      ->kick[readers[i]];
    end
    wait_idle("read rate");
    rate_sampling = 0;
    measuring = 0;
    if (rate_samples[$][RateBeats] != 16 * count * txns_per_node) begin
      fail($sformatf("read rate: %0d R beats at the target, expected %0d", rate_samples[$][RateBeats],
                     16 * count * txns_per_node));
    end
    if (rate_samples[$][RateReadyLow] != 0) begin
      fail($sformatf("read rate: RREADY low in %0d port cycles", rate_samples[$][RateReadyLow]));
    end

    // Steady state: from the beat at a tenth of the run to the one at nine tenths, but only while
    // reads are still presented at the target, and where the staging fills, only once the reads
    // presented before it are answered. Until then the port can outrun the local link.
    low = int'(rate_beat_cycles[rate_beat_cycles.size() / 10]);
    high = int'(rate_beat_cycles[rate_beat_cycles.size() - 1 - rate_beat_cycles.size() / 10]);
    fill = -1;
    last_ar = 0;
    for (int cycle = 1; cycle < rate_samples.size(); cycle++) begin
      if (fill < 0 && rate_between(RateRoomWait, cycle - 1, cycle) != 0) fill = cycle;
      if (rate_between(RateArTaken, cycle - 1, cycle) != 0) last_ar = cycle;
    end
    if (fill >= 0 && fill + latency + 16 > low) low = fill + latency + 16;
    if (last_ar < high) high = last_ar;
    if (high - low < 17 * 20) begin
      fail($sformatf("read rate: steady window of %0d cycles is too short (staging full at %0d, last AR at %0d)",
                     high - low, fill, last_ar));
    end
    cycles = high - low;
    rate = real'(rate_between(RateBeats, low, high)) / cycles;
    link_share = real'(rate_between(RateFlitSent, low, high)) / cycles;
    stream_busy = real'(rate_between(RateFlitSent, low, high) + rate_between(RateLinkWait, low, high))
                  / cycles;

    // Evidence
    $display("read path: target %0d, port cycles %0d to %0d, staging first full at cycle %0d, last AR at cycle %0d",
             target, low, high, fill, last_ar);
    $display("read path: next bulk read absent %0d, waiting for a return-ID entry %0d, for staging room %0d, for the AR register %0d cycles; ARVALID without ARREADY %0d; %0d ARs; mean bulk staging room %.1f beats; %.2f reads between AR and RLAST",
             rate_between(RateNoRequest, low, high), rate_between(RateTableWait, low, high),
             rate_between(RateRoomWait, low, high), rate_between(RateArRegWait, low, high),
             rate_between(RatePortWait, low, high), rate_between(RateArTaken, low, high),
             real'(rate_between(RateRoomSum, low, high)) / cycles,
             real'(rate_between(RateAtPortSum, low, high)) / cycles);
    $display("read path: bulk response stream sent a flit in %0d cycles, waited for the local link %0d (a head waiting for the four VC 3 credits in %0d), idled with its head loaded %0d, with a finished response not yet loaded %0d, with none finished %0d",
             rate_between(RateFlitSent, low, high), rate_between(RateLinkWait, low, high),
             rate_between(RateCreditWait, low, high), rate_between(RateHeadWait, low, high),
             rate_between(RateBuildWait, low, high),
             rate_between(RateNoneDone, low, high));
    reader_cycles = 0;
    rob_waits = 0;
    id_waits = 0;
    foreach (readers[i]) begin
      longint beats;
      real in_flight;
      real slots;
      beats = rate_between(reader_count(i, ReaderBeats), low, high);
      in_flight = real'(rate_between(reader_count(i, ReaderBeatsOut), low, high)) / cycles / 16;
      slots = real'(rate_between(reader_count(i, ReaderSlotsUsed), low, high)) / cycles;
      $display("read path: reader %0d, %0d links: %.3f R beats per cycle, %.2f reads in flight, %.0f cycles from AR to RLAST, %.1f reorder-buffer slots in use, each held %.0f cycles; ARVALID waited %0d cycles, %0d with no reorder-buffer room, %0d with %0d IDs in flight; no AR to present %0d cycles",
               readers[i], gx_model_hops(readers[i], target), real'(beats) / cycles, in_flight,
               beats == 0 ? 0.0 : in_flight * 16 * cycles / beats, slots,
               beats == 0 ? 0.0 : slots * cycles / beats,
               rate_between(reader_count(i, ReaderArWait), low, high),
               rate_between(reader_count(i, ReaderRobWait), low, high),
               rate_between(reader_count(i, ReaderIdWait), low, high), Cfg.NumIds,
               rate_between(reader_count(i, ReaderArIdle), low, high));
      reader_cycles += cycles;
      rob_waits += rate_between(reader_count(i, ReaderRobWait), low, high);
      id_waits += rate_between(reader_count(i, ReaderIdWait), low, high);
    end

    // The unit that held reads back in most of the window. A response stream that always had a
    // packet to send is held by the local link, whatever waits behind it.
    if (stream_busy >= 0.99) limit = "local link";
    else if (2 * rob_waits >= reader_cycles) limit = "initiator reorder buffer";
    else if (2 * id_waits >= reader_cycles) limit = "initiator ID table";
    else if (2 * rate_between(RateTableWait, low, high) >= cycles) limit = "return-ID table";
    else if (2 * rate_between(RateRoomWait, low, high) >= cycles) limit = "response staging";
    else if (2 * (rate_between(RateArRegWait, low, high) + rate_between(RatePortWait, low, high))
             >= cycles) limit = "AR issue";
    else limit = "none found";
    $display("read rate: %0d readers (%s) at target %0d, latency %0d: %.3f R beats per port cycle, %.3f response beats left on the local link, limited by %s",
             count, names, target, latency, rate, link_share * 16 / 17, limit);

    // A bulk response head waits at most one credit loop after the tail before it, so a port
    // whose responses queue sends 17 flits in at most 20 cycles. The beats that arrive and those
    // that leave are both held to that, less one packet for where the window cuts the stream.
    if (check != 0 && (rate_between(RateBeats, low, high) * 20 < 16 * cycles - 20 * 16
                       || rate_between(RateFlitSent, low, high) * 20 < 17 * cycles - 20 * 17)) begin
      fail($sformatf("read rate: %.3f R beats per port cycle and %.3f leaving, below 16/20", rate,
                     link_share * 16 / 17));
    end
    if (check != 0 && rate_between(RateHeadWait, low, high) + rate_between(RateBuildWait, low, high)
        + rate_between(RateNoneDone, low, high) != 0) begin
      fail("read rate: the bulk response stream idled in the steady window");
    end
  endtask

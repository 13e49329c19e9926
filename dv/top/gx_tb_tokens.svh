  // Critical reads back to back and split at a small bucket, with critical writes waiting

  typedef struct {
    bit     write;
    int     beats;
    int     burst;     // read or write burst of the source, in acceptance order
    int     piece;     // piece of that burst
    int     phase;
    int     target;
    longint earliest;  // first cycle the rule lets it take tokens, from the handshakes
    longint stamp;     // head timestamp in our count, -1 until its request leaves the mesh
  } token_piece_t;

  int           token_source = -1;
  int           token_rate;
  int           token_depth;
  token_piece_t token_pieces[$];
  int           token_read_pieces[$];
  int           token_write_pieces[$];
  int           token_reads_ejected;
  int           token_writes_ejected;
  int           token_read_bursts;
  int           token_write_bursts;
  int           token_phase;
  string        token_phase_names[$];
  int           token_next_id;

  // Handshakes at the source, in our count
  longint       token_ar_cycles[$];
  longint       token_aw_cycles[$];
  longint       token_wlast_cycles[$];

  function automatic void token_sample(longint cycle);
    if (token_source < 0) return;
    if (init_req[token_source].ar_valid && init_rsp[token_source].ar_ready) begin
      token_ar_cycles.push_back(cycle);
    end
    if (init_req[token_source].aw_valid && init_rsp[token_source].aw_ready) begin
      token_aw_cycles.push_back(cycle);
    end
    if (init_req[token_source].w_valid && init_rsp[token_source].w_ready
        && init_req[token_source].w.last) begin
      token_wlast_cycles.push_back(cycle);
    end
  endfunction

  // A critical request of the source has left the mesh. Requests of one kind keep their order,
  // because they share the critical VC and the XY route.
  function automatic void token_ejected(int node, qos_packet_t packet, longint stamp);
    int index;
    if (token_source < 0 || packet.source != token_source || !packet.crit || packet.msg >= 2) return;
    if (packet.msg == 1 ? token_writes_ejected >= token_write_pieces.size()
        : token_reads_ejected >= token_read_pieces.size()) begin
      fail($sformatf("tokens: a critical %s request from node %0d that the test did not send",
                     packet.msg == 1 ? "write" : "read", token_source));
    end
    if (packet.msg == 1) index = token_write_pieces[token_writes_ejected++];
    else index = token_read_pieces[token_reads_ejected++];
    if (node != token_pieces[index].target) begin
      fail($sformatf("tokens: %s left the mesh at node %0d, sent to %0d", token_name(index), node,
                     token_pieces[index].target));
    end
    if (packet.flits != (packet.msg == 1 ? token_pieces[index].beats + 1 : 1)) begin
      fail($sformatf("tokens: %s has %0d flits", token_name(index), packet.flits));
    end
    token_pieces[index].stamp = stamp;
  endfunction

  function automatic string token_name(int index);
    token_piece_t piece;
    piece = token_pieces[index];
    if (piece.write) return $sformatf("write %0d (%0d beats)", piece.burst, piece.beats);
    return $sformatf("read %0d piece %0d (%0d beats)", piece.burst, piece.piece, piece.beats);
  endfunction

  function automatic int token_charge(int index);
    return token_pieces[index].beats + 2;
  endfunction

  // A critical INCR burst of flit-width beats from the start of a page of its own. Its pieces
  // hold 16 network beats each, the last one the rest.
  function automatic void token_send(int target, bit write, int beats);
    gx_txn_t txn;
    txn = qos_piece(token_source, target, write, beats, 12,
                    id_map[token_source][token_next_id % 256]);
    txn.addr = mapped_pages[target][token_next_id % 16] << 12;
    token_next_id++;
    for (int first = 0; first < beats; first += 16) begin
      token_piece_t piece;
      piece = '{write: write, beats: beats - first < 16 ? beats - first : 16,
                burst: write ? token_write_bursts : token_read_bursts, piece: first / 16,
                phase: token_phase, target: target, earliest: -1, stamp: -1};
      if (write) token_write_pieces.push_back(token_pieces.size());
      else token_read_pieces.push_back(token_pieces.size());
      token_pieces.push_back(piece);
    end
    if (write) begin
      token_write_bursts++;
      write_queue[token_source].push_back(txn);
    end else begin
      token_read_bursts++;
      read_queue[token_source].push_back(txn);
    end
  endfunction

  // Idle, then long enough for the bucket to refill from empty
  task automatic token_next_phase(string name);
    /*verilator no_inline_task*/
    wait_idle(name);
    repeat ((token_depth * 1024 + token_rate - 1) / token_rate + 2) @(posedge clk);
    token_phase = token_phase_names.size();
    token_phase_names.push_back(name);
  endtask

  // Until the source has made `goal` AR handshakes, or `goal` WLAST handshakes
  task automatic token_wait(bit write, int goal, int limit);
    /*verilator no_inline_task*/
    for (int cycle = 0; (write ? token_wlast_cycles.size() : token_ar_cycles.size()) < goal;
         cycle++) begin
      if (cycle == limit) begin
        fail($sformatf("tokens: no %s handshake within %0d cycles", write ? "WLAST" : "AR", limit));
      end
      @(posedge clk);
    end
  endtask

  // Lower bound of the cycle in which a piece can take tokens: its AR handshake, or the AW and
  // last W handshake of a write
  function automatic longint token_first_cycle(int index);
    token_piece_t piece;
    piece = token_pieces[index];
    if (!piece.write) return token_ar_cycles[piece.burst];
    return token_aw_cycles[piece.burst] > token_wlast_cycles[piece.burst]
           ? token_aw_cycles[piece.burst] : token_wlast_cycles[piece.burst];
  endfunction

  // The bucket rule on the pieces of one phase, each arriving at its first cycle: the earliest
  // cycle at which each can take tokens, and the order of the releases. The bucket is full at
  // the start of a phase. Reads and writes each go in acceptance order, and when both wait the
  // kind other than the one released last goes first.
  function automatic void token_rule(int phase, ref bit last_write, output int order[$]);
    int reads[$];
    int writes[$];
    int read_next;
    int write_next;
    longint level;
    longint cycle;
    longint start;
    order.delete();
    foreach (token_read_pieces[i]) begin
      if (token_pieces[token_read_pieces[i]].phase == phase) reads.push_back(token_read_pieces[i]);
    end
    foreach (token_write_pieces[i]) begin
      if (token_pieces[token_write_pieces[i]].phase == phase) writes.push_back(token_write_pieces[i]);
    end
    start = -1;
    foreach (token_pieces[i]) begin
      if (token_pieces[i].phase == phase && (start < 0 || token_first_cycle(i) < start)) begin
        start = token_first_cycle(i);
      end
    end
    level = longint'(token_depth) * 1024;
    read_next = 0;
    write_next = 0;
    for (cycle = start; read_next < reads.size() || write_next < writes.size(); cycle++) begin
      bit read_waits;
      bit write_waits;
      int chosen;
      int charge;
      if (cycle > start + 100000) fail($sformatf("tokens, %s: the bucket rule ran away", token_phase_names[phase]));
      read_waits = read_next < reads.size() && token_first_cycle(reads[read_next]) <= cycle;
      write_waits = write_next < writes.size() && token_first_cycle(writes[write_next]) <= cycle;
      chosen = -1;
      if (read_waits && (!write_waits || last_write)) chosen = reads[read_next];
      else if (write_waits) chosen = writes[write_next];
      charge = 0;
      if (chosen >= 0 && level >= longint'(token_charge(chosen)) * 1024) begin
        charge = token_charge(chosen);
        token_pieces[chosen].earliest = cycle;
        order.push_back(chosen);
        last_write = token_pieces[chosen].write;
        if (last_write) write_next++;
        else read_next++;
      end
      level = level - longint'(charge) * 1024 + token_rate;
      if (level > longint'(token_depth) * 1024) level = longint'(token_depth) * 1024;
    end
  endfunction

  // Pieces that take tokens in cycles a to b spend at most S + g (b - a) flits, and at most one
  // takes tokens per cycle. A piece takes them no earlier than its first cycle and no later than
  // its timestamp, so we check every window from a first cycle to a timestamp.
  function automatic int token_windows();
    int failures;
    failures = 0;
    foreach (token_pieces[i]) begin
      longint from;
      from = token_first_cycle(i);
      foreach (token_pieces[j]) begin
        longint to;
        longint spent;
        int count;
        to = token_pieces[j].stamp;
        if (to < from) continue;
        spent = 0;
        count = 0;
        foreach (token_pieces[k]) begin
          if (token_first_cycle(k) >= from && token_pieces[k].stamp <= to) begin
            spent += token_charge(k);
            count++;
          end
        end
        if (spent * 1024 > longint'(token_depth) * 1024 + longint'(token_rate) * (to - from)
            || longint'(count) > to - from + 1) begin
          failures++;
          if (failures <= 5) begin
            $display("tokens: %0d pieces of %0d flits in all took tokens in cycles %0d to %0d, the bucket pays at most %0d/1024 flits",
                     count, spent, from, to,
                     longint'(token_depth) * 1024 + longint'(token_rate) * (to - from));
            foreach (token_pieces[k]) begin
              if (token_first_cycle(k) >= from && token_pieces[k].stamp <= to) begin
                $display("  %s: first cycle %0d, timestamp %0d", token_name(k), token_first_cycle(k),
                         token_pieces[k].stamp);
              end
            end
          end
        end
      end
    end
    return failures;
  endfunction

  task automatic token_check();
    /*verilator no_inline_task*/
    bit last_write;
    int failures;
    int early;

    // Every request left the mesh, and every handshake was seen
    if (token_reads_ejected != token_read_pieces.size()
        || token_writes_ejected != token_write_pieces.size()) begin
      fail($sformatf("tokens: %0d of %0d read pieces and %0d of %0d write pieces left the mesh",
                     token_reads_ejected, token_read_pieces.size(), token_writes_ejected,
                     token_write_pieces.size()));
    end
    if (token_ar_cycles.size() != token_read_bursts || token_aw_cycles.size() != token_write_bursts
        || token_wlast_cycles.size() != token_write_bursts) begin
      fail($sformatf("tokens: %0d AR, %0d AW and %0d WLAST handshakes for %0d reads and %0d writes",
                     token_ar_cycles.size(), token_aw_cycles.size(), token_wlast_cycles.size(),
                     token_read_bursts, token_write_bursts));
    end

    // Each phase against the rule, in order, the turn carried from phase to phase. After reset a
    // read goes first, as after a write.
    failures = 0;
    last_write = 1;
    foreach (token_phase_names[phase]) begin
      int order[$];
      int first_late;
      int last_late;
      token_rule(phase, last_write, order);
      first_late = 1 << 30;
      last_late = -(1 << 30);
      foreach (order[k]) begin
        int index;
        int late;
        index = order[k];
        late = int'(token_pieces[index].stamp - token_pieces[index].earliest);
        if (late < first_late) first_late = late;
        if (late > last_late) last_late = late;
        if (late < 0) begin
          failures++;
          $display("tokens, %s: %s has timestamp %0d, %0d cycles before the bucket can pay its %0d flits",
                   token_phase_names[phase], token_name(index), token_pieces[index].stamp, -late,
                   token_charge(index));
        end
        if (k > 0 && token_pieces[index].stamp < token_pieces[order[k - 1]].stamp) begin
          failures++;
          $display("tokens, %s: %s (timestamp %0d) went before %s (timestamp %0d), against the order of the rule",
                   token_phase_names[phase], token_name(index), token_pieces[index].stamp,
                   token_name(order[k - 1]), token_pieces[order[k - 1]].stamp);
        end
      end
      $display("tokens, %s: %0d pieces, timestamps %0d to %0d cycles after the earliest cycle of the rule",
               token_phase_names[phase], order.size(), first_late, last_late);
      foreach (order[k]) begin
        $display("  %s: first cycle %0d, earliest %0d, timestamp %0d", token_name(order[k]),
                 token_first_cycle(order[k]), token_pieces[order[k]].earliest,
                 token_pieces[order[k]].stamp);
      end
    end

    early = token_windows();
    if (early != 0) $display("tokens: %0d windows in which the pieces spent more than the bucket held", early);
    if (failures != 0 || early != 0) begin
      fail($sformatf("tokens: %0d pieces early or out of order, %0d windows overspent", failures, early));
    end
  endtask

  task automatic run_crit_back_to_back();
    /*verilator no_inline_task*/
    int target;
    int count;
    if (!$value$plusargs("rate=%d", token_rate)) token_rate = 64;
    token_depth = 18;
    token_source = -1;
    token_pieces.delete();
    token_read_pieces.delete();
    token_write_pieces.delete();
    token_phase_names.delete();
    token_ar_cycles.delete();
    token_aw_cycles.delete();
    token_wlast_cycles.delete();
    token_reads_ejected = 0;
    token_writes_ejected = 0;
    token_read_bursts = 0;
    token_write_bursts = 0;
    token_next_id = 0;

    program_plain_map();
    qos_start();
    qos_calibrate();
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
    max_reads_out = 16;
    max_writes_out = 16;

    token_source = waiting_source();
    target = (token_source + 1) % Nodes;
    apb_write('h300 + 8 * token_source, 8);
    apb_write('h304 + 8 * token_source, (token_depth << 16) | token_rate);
    $display("tokens: initiator %0d to target %0d at rate %0d/1024 and depth %0d", token_source,
             target, token_rate, token_depth);

    // Six single-beat reads empty the bucket, so the seventh waits for 3 flits
    token_next_phase("single-beat reads");
    repeat (7) token_send(target, 0, 1);

    // A 16-beat read empties the bucket, and the reads behind it wait
    token_next_phase("16-beat read, then single-beat reads");
    token_send(target, 0, 16);
    repeat (2) token_send(target, 0, 1);

    // Three four-beat reads leave under one flit, and the fourth waits
    token_next_phase("four-beat reads");
    repeat (4) token_send(target, 0, 4);

    // Bursts of 32 and 20 beats split into pieces of 16 and 16, 16 and 4
    token_next_phase("split reads");
    token_send(target, 0, 32);
    token_send(target, 0, 20);
    token_send(target, 0, 1);

    // A single-beat read offered while the second piece of a split read waits for its 6 flits.
    // The bucket holds its 3 flits by then, and it must still wait for the piece ahead of it.
    token_next_phase("single-beat read behind a held piece");
    count = token_ar_cycles.size();
    token_send(target, 0, 20);
    token_wait(0, count + 1, 200);
    repeat (60) @(posedge clk);
    token_send(target, 0, 1);

    // A write waits for 18 flits after a four-beat read, and a single-beat read offered then
    // must wait behind it, because a read went last
    token_next_phase("single-beat read behind a waiting write");
    count = token_wlast_cycles.size();
    token_send(target, 0, 4);
    token_send(target, 1, 16);
    token_wait(1, count + 1, 200);
    repeat (20) @(posedge clk);
    token_send(target, 0, 1);

    // A write empties the bucket, then two split reads and two writes follow. The writes are
    // offered once the first read has been taken, so that its first piece already waits when
    // they arrive, and from then on a read and a write wait at every release and take turns.
    // No turn then depends on the cycle in which a piece reaches the regulator.
    token_next_phase("split reads and waiting writes");
    count = token_wlast_cycles.size();
    token_send(target, 1, 16);
    token_wait(1, count + 1, 200);
    repeat (40) @(posedge clk);
    count = token_ar_cycles.size();
    token_send(target, 0, 32);
    token_send(target, 0, 32);
    token_wait(0, count + 1, 200);
    repeat (8) @(posedge clk);
    token_send(target, 1, 16);
    token_send(target, 1, 16);

    wait_idle("tokens");
    token_check();
    token_source = -1;
  endtask

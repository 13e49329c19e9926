  // Back-to-back AR and AW acceptance at idle ports of the same-clock builds

  int accept_misses;

  function automatic gx_txn_t accept_txn(int source, int target, bit write, int index);
    gx_txn_t txn;
    txn = make_burst(source, Nodes, write, mapped_pages[target][source % 16],
                     port_bytes(Cfg.InitWidth[source]), id_map[source][index]);
    txn.burst = BurstIncr;
    txn.size = 3;
    txn.len = 0;
    txn.addr = (txn.addr & ~longint'('hFFF)) + longint'(64 * index);
    txn.qos = 0;
    txn.lock = 0;
    txn.strobe_mode = 0;
    return txn;
  endfunction

  // Handshake cycles from the first, as offsets: 0 1 2 ...
  function automatic string accept_offsets(longint cycles[$], int first);
    string text;
    text = "";
    for (int i = first; i < cycles.size(); i++) text = {text, $sformatf(" %0d", cycles[i] - cycles[first])};
    return text;
  endfunction

  function automatic void accept_miss(string text);
    accept_misses++;
    $display("ERROR %0t ps (mesh cycle %0d): %s", $time, mesh_cycle, text);
  endfunction

  // Bulk ARs offered back to back at an idle port, one more than the port takes in a row. The
  // large build takes five, the third of which waits in the slot for the bulk stream. The small
  // build takes four, because the registered room of its 32-slot reorder buffer cannot cover a
  // second first piece behind a possible grant.
  task automatic accept_reads(int node);
    /*verilator no_inline_task*/
    int first;
    int row;
    bit missed;
    row = Cfg.RobSlots <= 32 ? 4 : 5;
    first = ar_accept_cycles[node].size();
    if (init_rsp[node].ar_ready !== 1'b1) begin
      accept_miss($sformatf("initiator %0d: ARREADY %b at an idle port", node,
                            init_rsp[node].ar_ready));
    end
    for (int index = 0; index <= row; index++) begin
      read_queue[node].push_back(accept_txn(node, (node + index) % Nodes, 0, index));
    end
    while (ar_accept_cycles[node].size() < first + row + 1) @(posedge clk);
    missed = ar_accept_cycles[node][first + row] == ar_accept_cycles[node][first] + row;
    for (int i = 1; i < row; i++) begin
      if (ar_accept_cycles[node][first + i] != ar_accept_cycles[node][first] + i) missed = 1;
    end
    if (missed) begin
      accept_miss($sformatf("initiator %0d: %0d bulk ARs offered back to back were handshaken at cycles%s, expected %0d in a row and none at cycle %0d",
                            node, row + 1, accept_offsets(ar_accept_cycles[node], first), row, row));
    end
    wait_idle("");
  endtask

  // An unmapped AR always enters the slot, in the cycle after its handshake. The buffer then
  // stops popping, so it fills with the next two ARs and ARREADY is low in the fourth cycle.
  task automatic accept_unmapped_read(int node);
    /*verilator no_inline_task*/
    gx_txn_t txn;
    int first;
    first = ar_accept_cycles[node].size();
    txn = accept_txn(node, node, 0, 4);
    txn.addr = (unmapped_pages[0] << 12) + longint'(64 * node);
    read_queue[node].push_back(txn);
    for (int index = 5; index < 8; index++) read_queue[node].push_back(accept_txn(node, node, 0, index));
    while (ar_accept_cycles[node].size() < first + 4) @(posedge clk);
    if (ar_accept_cycles[node][first + 2] != ar_accept_cycles[node][first] + 2
        || ar_accept_cycles[node][first + 3] == ar_accept_cycles[node][first] + 3) begin
      accept_miss($sformatf("initiator %0d: an unmapped AR and three ARs behind it were handshaken at cycles%s, expected 0 1 2 and none at cycle 3",
                            node, accept_offsets(ar_accept_cycles[node], first)));
    end
    wait_idle("");
  endtask

  // AWs with no W beat offered. Seven are handshaken in a row, and AWREADY is low in the eighth
  // cycle because seven AWs then wait for their beats.
  task automatic accept_writes_alone(int node);
    /*verilator no_inline_task*/
    int first;
    int taken;
    first = aw_accept_cycles[node].size();
    if (init_rsp[node].aw_ready !== 1'b1) begin
      accept_miss($sformatf("initiator %0d: AWREADY %b at an idle port", node,
                            init_rsp[node].aw_ready));
    end
    w_hold[node] = 1;
    for (int index = 0; index < 8; index++) begin
      write_queue[node].push_back(accept_txn(node, (node + index) % Nodes, 1, index));
    end
    repeat (40) @(posedge clk);
    taken = aw_accept_cycles[node].size() - first;
    if (taken < 7 || aw_accept_cycles[node][first + 6] != aw_accept_cycles[node][first] + 6
        || (taken > 7 && aw_accept_cycles[node][first + 7] == aw_accept_cycles[node][first] + 7)) begin
      accept_miss($sformatf("initiator %0d: eight AWs offered back to back with no W beat were handshaken at cycles%s within 40 cycles, expected 0 to 6 and none at cycle 7",
                            node, accept_offsets(aw_accept_cycles[node], first)));
    end
    $display("initiator %0d: %0d of eight AWs with no W beat handshaken within 40 cycles", node, taken);
    w_hold[node] = 0;
    wait_idle("");
  endtask

  // Eight single-beat AWs, each with its W beat offered from the same cycle. The AWs go in eight
  // cycles in a row, and no beat is taken before the cycle after its own AW handshake.
  task automatic accept_writes_with_data(int node);
    /*verilator no_inline_task*/
    int first;
    int aws;
    int beats;
    first = aw_accept_cycles[node].size();
    for (int index = 0; index < 8; index++) begin
      write_queue[node].push_back(accept_txn(node, (node + index) % Nodes, 1, index));
    end

    aws = 0;
    beats = 0;
    while (beats < 8) begin
      @(posedge clk);
      if (init_req[node].w_valid && init_rsp[node].w_ready) begin
        if (beats >= aws) begin
          accept_miss($sformatf("initiator %0d: the W beat of AW %0d was handshaken no later than that AW",
                                node, beats));
        end
        beats++;
      end
      if (init_req[node].aw_valid && init_rsp[node].aw_ready) aws++;
    end

    if (aw_accept_cycles[node][first + 7] != aw_accept_cycles[node][first] + 7) begin
      accept_miss($sformatf("initiator %0d: eight AWs offered back to back with their W beats were handshaken at cycles%s, expected 0 to 7",
                            node, accept_offsets(aw_accept_cycles[node], first)));
    end
    wait_idle("");
  endtask

  task automatic run_accept();
    /*verilator no_inline_task*/
    if (Cfg.InitAsync != '0) fail("the acceptance test needs a same-clock build");
    program_plain_map();
    quiet = 1;
    request_gap_pct = 0;
    w_gap_pct = 0;
    w_lead_pct = 0;
    aw_back_to_back = 1;
    rready_pct = 100;
    bready_pct = 100;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    latency_min = 1;
    latency_max = 1;
    accept_misses = 0;
    for (int node = 0; node < Nodes; node++) begin
      wait_idle("");
      accept_reads(node);
      accept_unmapped_read(node);
      accept_writes_alone(node);
      accept_writes_with_data(node);
    end
    quiet = 0;
    wait_idle("acceptance");
    $display("%s: %0d acceptance checks missed over %0d ports", target_name, accept_misses, Nodes);
    if (accept_misses != 0) fail($sformatf("%0d acceptance checks missed", accept_misses));
  endtask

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

  // Six bulk ARs offered back to back at an idle port. The large build takes five in a row and
  // none in the sixth cycle. The small build takes four, none in the fifth cycle and the fifth AR
  // in the sixth, because the registered room of its 32-slot reorder buffer cannot cover a second
  // first piece behind a possible grant.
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
    for (int index = 0; index < 6; index++) begin
      read_queue[node].push_back(accept_txn(node, (node + index) % Nodes, 0, index));
    end
    while (ar_accept_cycles[node].size() < first + 6) @(posedge clk);
    missed = ar_accept_cycles[node][first + row] == ar_accept_cycles[node][first] + row;
    for (int i = 1; i < row; i++) begin
      if (ar_accept_cycles[node][first + i] != ar_accept_cycles[node][first] + i) missed = 1;
    end
    if (row == 4 && ar_accept_cycles[node][first + 4] != ar_accept_cycles[node][first] + 5) missed = 1;
    if (missed) begin
      accept_miss($sformatf("initiator %0d: six bulk ARs offered back to back were handshaken at cycles%s, expected %0d in a row and none at cycle %0d%s",
                            node, accept_offsets(ar_accept_cycles[node], first), row, row,
                            row == 4 ? ", then one at cycle 5" : ""));
    end
    wait_idle("");
  endtask

  // The AR buffer has room for the AR behind an unmapped one in the next cycle
  task automatic accept_unmapped_read(int node);
    /*verilator no_inline_task*/
    gx_txn_t txn;
    int first;
    first = ar_accept_cycles[node].size();
    txn = accept_txn(node, node, 0, 4);
    txn.addr = (unmapped_pages[0] << 12) + longint'(64 * node);
    read_queue[node].push_back(txn);
    read_queue[node].push_back(accept_txn(node, node, 0, 5));
    while (ar_accept_cycles[node].size() < first + 2) @(posedge clk);
    if (ar_accept_cycles[node][first + 1] != ar_accept_cycles[node][first] + 1) begin
      accept_miss($sformatf("initiator %0d: the AR behind an unmapped AR was handshaken at cycles%s, expected 0 1",
                            node, accept_offsets(ar_accept_cycles[node], first)));
    end
    wait_idle("");
  endtask

  // Seven AWs with no W beat offered, then an eighth that has no place to go
  task automatic accept_writes_alone(int node);
    /*verilator no_inline_task*/
    int first;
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
    if (aw_accept_cycles[node].size() - first != 7
        || aw_accept_cycles[node][first + 6] != aw_accept_cycles[node][first] + 6) begin
      accept_miss($sformatf("initiator %0d: eight AWs offered back to back with no W beat were handshaken at cycles%s within 40 cycles, expected 0 to 6 and no eighth",
                            node, accept_offsets(aw_accept_cycles[node], first)));
    end
    w_hold[node] = 0;
    wait_idle("");
  endtask

  // Eight AWs, each with its W beat offered from the same cycle
  task automatic accept_writes_with_data(int node);
    /*verilator no_inline_task*/
    int first;
    first = aw_accept_cycles[node].size();
    for (int index = 0; index < 8; index++) begin
      write_queue[node].push_back(accept_txn(node, (node + index) % Nodes, 1, index));
    end
    while (aw_accept_cycles[node].size() < first + 8) @(posedge clk);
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

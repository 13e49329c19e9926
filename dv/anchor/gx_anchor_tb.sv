// Anchoring tests of the router mesh, with a cycle reference per router
module gx_anchor_tb;
  import gx_pkg::*;
  import gx_anchor_ref_pkg::*;
  import gx_link_attrib_pkg::*;

  // Build under test
`ifdef GX_LARGE
  localparam gx_cfg_t Cfg = GxCfgLarge;
  localparam string BuildName = "large";
`else
  localparam gx_cfg_t Cfg = GxCfgSmall;
  localparam string BuildName = "small";
`endif

  localparam int MeshX = Cfg.MeshX;
  localparam int MeshY = Cfg.MeshY;
  localparam int NumNodes = MeshX * MeshY;
  localparam int PayloadWidth = gx_payload_width(Cfg);
  localparam int Depth = Cfg.VcDepth;
  localparam int North = 0;
  localparam int East = 1;
  localparam int South = 2;
  localparam int West = 3;
  localparam int Inject = 5;
  localparam int ClockHalf = 5;

  typedef logic [PayloadWidth-1:0] payload_t;
  typedef gx_router_ref#(PayloadWidth) router_ref_t;
  typedef router_ref_t::flit_t ref_flit_t;

  typedef struct {
    longint   id;
    int       src;
    int       dst;
    int       vc;
    int       len;
    bit       measured;
    longint   head_cycle;
    payload_t head;
  } packet_t;

  // DUT
  logic clk;
  logic rst_n;
  gx_flit_ctl_t [NumNodes-1:0] inj_ctl;
  logic [NumNodes-1:0][PayloadWidth-1:0] inj_payload;
  gx_link_rev_t [NumNodes-1:0] inj_rev;
  gx_flit_ctl_t [NumNodes-1:0] ej_ctl;
  logic [NumNodes-1:0][PayloadWidth-1:0] ej_payload;
  logic [NumNodes-1:0][NumVcs-1:0] ej_credit;
  logic [NumNodes-1:0][NumPorts-1:0] anchor_en;
  logic [AnchorTimeoutWidth-1:0] anchor_timeout;

  gx_mesh #(
    .Cfg(Cfg)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .inj_ctl       (inj_ctl),
    .inj_payload   (inj_payload),
    .inj_rev       (inj_rev),
    .ej_ctl        (ej_ctl),
    .ej_payload    (ej_payload),
    .ej_credit     (ej_credit),
    .anchor_en     (anchor_en),
    .anchor_timeout(anchor_timeout)
  );

  always #(ClockHalf) clk = ~clk;

  // Settings
  string  test_name;
  string  target_name;
  longint max_cycles;
  int     load_permille;
  longint warmup_cycles;
  longint window_cycles;
  int     packets_per_node;
  int     target_anchor;
  int     backpressure;
  bit     bulk_only;

  // Run state
  longint cycle;
  bit     generating;
  bit     measuring;
  longint next_id;
  longint last_eject_cycle;
  longint stall_limit;

  // Packets and scoreboard
  packet_t packets[longint];
  longint  expected[NumNodes][NumNodes][NumVcs][$];
  longint  delivered;
  longint  flits_ejected;
  longint  window_flits;
  int      generated[NumNodes];
  int      measured_spans[$];
  longint  measured_late[$];
  int      late_where[3];
  longint  measured_left;

  // Injectors, one local link per node
  longint stream[NumNodes][NumVcs][$];
  int     inj_credit[NumNodes][NumVcs];
  bit     inj_busy[NumNodes][NumVcs];
  longint inj_packet[NumNodes][NumVcs];
  int     inj_index[NumNodes][NumVcs];
  int     inj_critical_last[NumNodes];
  int     inj_bulk_last[NumNodes];

  // Ejectors
  int     ej_fill[NumNodes][NumVcs];
  bit     ej_hold[NumNodes][NumVcs];
  bit     ej_odd_only[NumNodes][NumVcs];
  bit     ej_open[NumNodes][NumVcs];
  longint ej_packet[NumNodes][NumVcs];
  int     ej_index[NumNodes][NumVcs];
  int     ej_rate[NumNodes];
  longint ej_rate_until[NumNodes];

  // Link monitors
  int     link_count[NumNodes][NumPorts][NumVcs];
  bit     link_open[NumNodes][NumPorts][NumVcs];
  longint head_event[longint];
  longint tail_event[longint];
  logic [NumNodes*NumPorts*NumBulkVcs-1:0] request_trace[$];
  longint request_cycles;

  // Lost cycles of late packets, per link and reason
  gx_link_attrib #(PayloadWidth) attrib;
  longint attrib_late[$];
  string attrib_text[longint];

  // Router references
  router_ref_t model[NumNodes];
  int trace_node;
  longint trace_from;

  // Failure reporting
  // Under Verilator the functions marked no_inline_task stay calls. Inlined into every
  // unrolled loop iteration they made the C++ too large to compile in minutes.
  function automatic void fail(string message);
    /*verilator no_inline_task*/
    $display("ERROR cycle %0d: %s", cycle, message);
    $fatal(1, "%s failed at cycle %0d", target_name, cycle);
  endfunction

  // Geometry
  function automatic int route_port(int node, int dst);
    return xy_port(MeshX, node, dst);
  endfunction

  function automatic int next_node(int node, int port);
    return beyond(MeshX, MeshY, node, port);
  endfunction

  function automatic int opposite(int port);
    return (port + 2) % 4;
  endfunction

  // Reverse word seen by the upstream side of input port `port` of `node`
  function automatic gx_link_rev_t input_reverse(int node, int port);
    int upstream;
    if (port == Local) return inj_rev[node];
    upstream = next_node(node, port);
    if (upstream < 0) return '0;
    return dut.link_rev[upstream][opposite(port)];
  endfunction

  // Payloads: a xorshift stream seeded by packet and flit index
  function automatic payload_t fill(longint id, int index);
    /*verilator no_inline_task*/
    logic [63:0] state;
    payload_t word;
    state = {32'(id), 32'(index)} ^ 64'h9e37_79b9_7f4a_7c15;
    word = '0;
    for (int chunk = 0; chunk * 64 < PayloadWidth; chunk++) begin
      repeat (3) begin
        state = state ^ (state << 13);
        state = state ^ (state >> 7);
        state = state ^ (state << 17);
      end
      word = {word, state};
    end
    return word;
  endfunction

  // Body flit: packet id and index in the low 48 bits
  function automatic payload_t body_payload(longint id, int index);
    payload_t word;
    word = fill(id, index);
    word[31:0] = 32'(id);
    word[39:32] = 8'(index);
    word[47:40] = 8'h5a;
    return word;
  endfunction

  function automatic gx_head_t head_of(payload_t word);
    return gx_head_t'(word[HeadWidth-1:0]);
  endfunction

  function automatic longint flit_packet(gx_flit_ctl_t ctl, payload_t word);
    if (ctl.head) return longint'(head_of(word).addr[31:0]);
    return longint'(word[31:0]);
  endfunction

  function automatic int head_dst(payload_t word);
    gx_head_t head;
    head = head_of(word);
    return int'(head.dst_y) * MeshX + int'(head.dst_x);
  endfunction

  // The port field sits in the lowest bits of the head
  function automatic bit same_head(payload_t seen, payload_t sent);
    return seen[PayloadWidth-1:$bits(gx_port_e)] == sent[PayloadWidth-1:$bits(gx_port_e)];
  endfunction

  function automatic string flit_text(gx_flit_ctl_t ctl, payload_t word);
    /*verilator no_inline_task*/
    return $sformatf("%s vc %0d tail %0d packet %0d", ctl.head ? "head" : "body", ctl.vc,
                     ctl.tail, flit_packet(ctl, word));
  endfunction

  // Packets
  function automatic longint new_packet(int src, int dst, int vc, int len);
    packet_t packet;
    gx_head_t head;
    packet.id = next_id++;
    packet.src = src;
    packet.dst = dst;
    packet.vc = vc;
    packet.len = len;
    packet.measured = 0;
    packet.head_cycle = -1;
    head = '0;
    head.addr = AddrWidth'(packet.id);
    head.size = 3'($urandom());
    head.burst = 2'($urandom());
    head.qos = 4'($urandom());
    head.timestamp = 16'(cycle);
    head.beats_m1 = 4'(len > 1 ? len - 2 : 0);
    head.tag = 6'(packet.id);
    head.local_id = 4'($urandom());
    head.crit = gx_vc_is_crit(gx_vc_t'(vc));
    if (vc < 2) head.msg = len > 1 ? MsgWriteReq : MsgReadReq;
    else head.msg = len > 1 ? MsgReadResp : MsgWriteResp;
    head.src_x = gx_coord_t'(src % MeshX);
    head.src_y = gx_coord_t'(src / MeshX);
    head.dst_x = gx_coord_t'(dst % MeshX);
    head.dst_y = gx_coord_t'(dst / MeshX);
    head.port = gx_port_e'(route_port(src, dst));
    packet.head = fill(packet.id, 255);
    packet.head[HeadWidth-1:0] = head;
    packets[packet.id] = packet;
    return packet.id;
  endfunction

  // Queue a packet on the interface stream of its VC
  function automatic longint send(int src, int dst, int vc, int len);
    longint id;
    id = new_packet(src, dst, vc, len);
    stream[src][vc].push_back(id);
    return id;
  endfunction

  // Environment state after a reset
  function automatic void clear_environment();
    packets.delete();
    head_event.delete();
    tail_event.delete();
    for (int node = 0; node < NumNodes; node++) begin
      inj_critical_last[node] = 2;
      inj_bulk_last[node] = 3;
      ej_rate[node] = 100;
      ej_rate_until[node] = 0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        stream[node][vc].delete();
        inj_credit[node][vc] = Depth;
        inj_busy[node][vc] = 0;
        inj_index[node][vc] = 0;
        ej_fill[node][vc] = 0;
        ej_hold[node][vc] = 0;
        ej_odd_only[node][vc] = 0;
        ej_open[node][vc] = 0;
        ej_index[node][vc] = 0;
        for (int dst = 0; dst < NumNodes; dst++) expected[node][dst][vc].delete();
      end
    end
    inj_ctl <= '0;
    inj_payload <= '0;
    ej_credit <= '0;
  endfunction

  function automatic void clear_monitors();
    for (int node = 0; node < NumNodes; node++) begin
      model[node].reset();
      for (int port = 0; port < NumPorts; port++) begin
        for (int vc = 0; vc < NumVcs; vc++) begin
          link_count[node][port][vc] = Depth;
          link_open[node][port][vc] = 0;
        end
      end
    end
  endfunction

  // Events: the first cycle a packet's head or tail is on a link
  function automatic longint event_key(longint id, int node, int port);
    return (id << 8) | longint'(node << 3) | longint'(port);
  endfunction

  function automatic longint head_on(longint id, int node, int port);
    longint key;
    key = event_key(id, node, port);
    return head_event.exists(key) ? head_event[key] : -1;
  endfunction

  function automatic longint tail_on(longint id, int node, int port);
    longint key;
    key = event_key(id, node, port);
    return tail_event.exists(key) ? tail_event[key] : -1;
  endfunction

  function automatic void note_flit(gx_flit_ctl_t ctl, payload_t word, int node, int port);
    longint key;
    key = event_key(flit_packet(ctl, word), node, port);
    if (ctl.head && !head_event.exists(key)) head_event[key] = cycle;
    if (ctl.tail && !tail_event.exists(key)) tail_event[key] = cycle;
  endfunction

  // Anchor request wire of input port `port` of `node` in a past cycle
  function automatic int trace_bit(int node, int port, int bulk);
    return (node * NumPorts + port) * NumBulkVcs + bulk;
  endfunction

  function automatic bit request_at(longint when, int node, int port, int bulk);
    if (when < 0 || when >= request_trace.size()) return 0;
    return request_trace[when][trace_bit(node, port, bulk)];
  endfunction

  function automatic bit request_now(int node, int port, int bulk);
    return request_at(cycle, node, port, bulk);
  endfunction

  // Reset: every output idle
  function automatic void check_quiet();
    /*verilator no_inline_task*/
    gx_flit_ctl_t sent;
    gx_flit_ctl_t seen;
    gx_link_rev_t reverse;
    for (int node = 0; node < NumNodes; node++) begin
      if (inj_rev[node] != '0) fail($sformatf("node %0d: inj_rev %b in reset", node, inj_rev[node]));
      if (ej_ctl[node].valid) fail($sformatf("node %0d: flit ejected in reset", node));
      for (int port = 0; port < NumPorts; port++) begin
        sent = dut.link_sent_ctl[node][port];
        seen = dut.link_ctl[node][port];
        reverse = dut.link_rev[node][port];
        if (sent.valid || seen.valid) fail($sformatf("node %0d port %0d: flit in reset", node, port));
        if (port != Local && reverse != '0) begin
          fail($sformatf("node %0d port %0d: reverse wires %b in reset", node, port, reverse));
        end
      end
    end
  endfunction

  function automatic void show_ports(int node);
    /*verilator no_inline_task*/
    gx_flit_ctl_t sent;
    for (int port = 0; port < NumPorts; port++) begin
      sent = dut.link_sent_ctl[node][port];
      $display("  port %0d: sent %s, reference %s", port,
               sent.valid ? flit_text(sent, dut.link_payload[node][port]) : "nothing",
               model[node].sent_valid[port] ? $sformatf("vc %0d packet %0d", model[node].sent_vc[port],
                                                        model[node].sent_flit[port].packet) : "nothing");
    end
  endfunction

  // Predictions of the last cycle against the wires of this one
  function automatic void compare_models();
    /*verilator no_inline_task*/
    gx_flit_ctl_t sent;
    gx_flit_ctl_t seen;
    gx_link_rev_t reverse;
    payload_t word;
    ref_flit_t flit;
    for (int node = 0; node < NumNodes; node++) begin
      for (int port = 0; port < NumPorts; port++) begin
        sent = dut.link_sent_ctl[node][port];
        seen = dut.link_ctl[node][port];
        word = dut.link_payload[node][port];
        if (seen != sent) begin
          fail($sformatf("node %0d port %0d: link_ctl %b differs from link_sent_ctl %b", node,
                         port, seen, sent));
        end
        flit = model[node].sent_flit[port];
        if (sent.valid != model[node].sent_valid[port]
            || (sent.valid && (int'(sent.vc) != model[node].sent_vc[port]
                               || sent.head != flit.head || sent.tail != flit.tail))) begin
          $display("%s", model[node].describe());
          show_ports(node);
          fail($sformatf("node %0d port %0d: sent %s, reference expects %s", node, port,
                         sent.valid ? flit_text(sent, word) : "nothing",
                         model[node].sent_valid[port] ?
                         $sformatf("%s vc %0d tail %0d packet %0d", flit.head ? "head" : "body",
                                   model[node].sent_vc[port], flit.tail, flit.packet)
                         : "nothing"));
        end
        if (sent.valid && word != flit.payload) begin
          fail($sformatf("node %0d port %0d: payload of %s differs from the flit that entered the router",
                         node, port, flit_text(sent, word)));
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (port != Local && next_node(node, port) < 0) continue;
        reverse = input_reverse(node, port);
        if (reverse.credit != model[node].credit_out[port]) begin
          $display("%s", model[node].describe());
          fail($sformatf("node %0d input %0d: credit %b, reference expects %b", node, port,
                         reverse.credit, model[node].credit_out[port]));
        end
        if (reverse.anchor_req != model[node].request_out[port]) begin
          $display("%s", model[node].describe());
          fail($sformatf("node %0d input %0d: anchor_req %b, reference expects %b", node, port,
                         reverse.anchor_req, model[node].request_out[port]));
        end
      end
    end
  endfunction

  // Link monitor: credit counters, one packet per VC, events and request trace
  function automatic void monitor_links();
    /*verilator no_inline_task*/
    gx_flit_ctl_t sent;
    gx_link_rev_t reverse;
    payload_t word;
    int vc;
    logic [NumNodes*NumPorts*NumBulkVcs-1:0] requests;

    requests = '0;
    for (int node = 0; node < NumNodes; node++) begin
      if (inj_ctl[node].valid) note_flit(inj_ctl[node], inj_payload[node], node, Inject);
      for (int port = 0; port < NumPorts; port++) begin
        sent = dut.link_sent_ctl[node][port];
        word = dut.link_payload[node][port];
        reverse = dut.link_rev[node][port];

        if (port != Local && next_node(node, port) < 0) begin
          if (sent.valid || reverse != '0) begin
            fail($sformatf("node %0d: activity on outward port %0d", node, port));
          end
          continue;
        end
        if (port == Local) begin
          if (reverse.anchor_req != '0) fail($sformatf("node %0d: anchor request from the ejector", node));
          if (reverse.credit != ej_credit[node]) fail($sformatf("node %0d: ejection credit differs", node));
          if (ej_ctl[node] != sent || (sent.valid && ej_payload[node] != word)) begin
            fail($sformatf("node %0d: ejection port differs from the local link", node));
          end
        end

        if (sent.valid) begin
          vc = sent.vc;
          note_flit(sent, word, node, port);
          if (sent.head) begin
            if (link_count[node][port][vc] != Depth) begin
              fail($sformatf("node %0d port %0d vc %0d: head sent with %0d of %0d credits", node,
                             port, vc, link_count[node][port][vc], Depth));
            end
            if (link_open[node][port][vc]) begin
              fail($sformatf("node %0d port %0d vc %0d: head inside an open packet", node, port, vc));
            end
            link_open[node][port][vc] = !sent.tail;
          end else begin
            if (!link_open[node][port][vc]) begin
              fail($sformatf("node %0d port %0d vc %0d: body flit outside a packet", node, port, vc));
            end
            if (sent.tail) link_open[node][port][vc] = 0;
          end
          link_count[node][port][vc]--;
          if (link_count[node][port][vc] < 0) begin
            fail($sformatf("node %0d port %0d vc %0d: flit sent without a credit", node, port, vc));
          end
        end
        for (int credit_vc = 0; credit_vc < NumVcs; credit_vc++) begin
          if (!reverse.credit[credit_vc]) continue;
          link_count[node][port][credit_vc]++;
          if (link_count[node][port][credit_vc] > Depth) begin
            fail($sformatf("node %0d port %0d vc %0d: credit counter above %0d", node, port,
                           credit_vc, Depth));
          end
        end
      end

      for (int port = 0; port < NumPorts; port++) begin
        reverse = input_reverse(node, port);
        for (int bulk = 0; bulk < NumBulkVcs; bulk++) begin
          requests[trace_bit(node, port, bulk)] = reverse.anchor_req[bulk];
        end
      end
    end
    if (requests != '0) request_cycles++;
    request_trace.push_back(requests);
  endfunction

  // Ejector arrivals against the scoreboard
  function automatic void eject_arrival(int node);
    /*verilator no_inline_task*/
    gx_flit_ctl_t ctl;
    payload_t word;
    gx_head_t head;
    packet_t packet;
    longint id;
    int vc;
    int src;

    ctl = ej_ctl[node];
    if (!ctl.valid) return;
    word = ej_payload[node];
    vc = ctl.vc;
    last_eject_cycle = cycle;
    flits_ejected++;
    if (measuring) window_flits++;
    if (ej_fill[node][vc] >= Depth) fail($sformatf("node %0d vc %0d: ejection buffer overflow", node, vc));
    ej_fill[node][vc]++;

    if (ctl.head) begin
      if (ej_open[node][vc]) fail($sformatf("node %0d vc %0d: head inside a packet", node, vc));
      head = head_of(word);
      src = int'(head.src_y) * MeshX + int'(head.src_x);
      if (head.port != PortLocal || head_dst(word) != node || head.src_x >= MeshX
          || head.src_y >= MeshY) begin
        fail($sformatf("node %0d: bad head %s", node, flit_text(ctl, word)));
      end
      if (expected[src][node][vc].size() == 0) begin
        fail($sformatf("node %0d: packet not expected (lost order or duplicate): %s", node,
                       flit_text(ctl, word)));
      end
      id = expected[src][node][vc][0];
      packet = packets[id];
      if (flit_packet(ctl, word) != id || !same_head(word, packet.head)) begin
        fail($sformatf("node %0d vc %0d from %0d: expected packet %0d, seen %s", node, vc, src,
                       id, flit_text(ctl, word)));
      end
      packets[id].head_cycle = cycle;
      ej_open[node][vc] = 1;
      ej_packet[node][vc] = id;
      ej_index[node][vc] = 0;
    end else begin
      if (!ej_open[node][vc]) fail($sformatf("node %0d vc %0d: body outside a packet", node, vc));
      id = ej_packet[node][vc];
      if (word != body_payload(id, ej_index[node][vc])) begin
        fail($sformatf("node %0d vc %0d: expected packet %0d index %0d, seen %s", node, vc, id,
                       ej_index[node][vc], flit_text(ctl, word)));
      end
    end
    packet = packets[id];
    if (ctl.tail != (ej_index[node][vc] == packet.len - 1)) begin
      fail($sformatf("node %0d vc %0d: tail flag %0d at index %0d of packet %0d (%0d flits)", node,
                     vc, ctl.tail, ej_index[node][vc], id, packet.len));
    end
    ej_index[node][vc]++;

    if (ctl.tail) begin
      void'(expected[packet.src][node][vc].pop_front());
      ej_open[node][vc] = 0;
      delivered++;
      if (packet.measured) begin
        measured_spans.push_back(int'(cycle - packet.head_cycle));
        if (cycle - packet.head_cycle > 19) measured_late.push_back(id);
        measured_left--;
      end
    end
  endfunction

  // Feed each reference the wires of this cycle
  function automatic void step_models();
    /*verilator no_inline_task*/
    gx_flit_ctl_t ctl;
    payload_t word;
    ref_flit_t flit;
    int upstream;
    for (int node = 0; node < NumNodes; node++) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (port == Local) begin
          ctl = inj_ctl[node];
          word = inj_payload[node];
        end else begin
          upstream = next_node(node, port);
          ctl = upstream < 0 ? '0 : dut.link_ctl[upstream][opposite(port)];
          word = upstream < 0 ? '0 : dut.link_payload[upstream][opposite(port)];
        end
        model[node].arrive_valid[port] = ctl.valid;
        model[node].arrive_vc[port] = ctl.vc;
        flit.head = ctl.head;
        flit.tail = ctl.tail;
        flit.dst = ctl.head ? head_dst(word) : -1;
        flit.packet = flit_packet(ctl, word);
        flit.payload = word;
        model[node].arrive_flit[port] = flit;
        model[node].credit_in[port] = dut.link_rev[node][port].credit;
        model[node].request_in[port] = dut.link_rev[node][port].anchor_req;
        model[node].enable[port] = anchor_en[node][port];
      end
      model[node].timeout = int'(anchor_timeout);
      if (node == trace_node && cycle >= trace_from) begin
        $display("cycle %0d %s", cycle, model[node].describe());
        for (int port = 0; port < NumPorts; port++) begin
          if (model[node].arrive_valid[port]) begin
            $display("  arrives on %0d: vc %0d head %0d tail %0d packet %0d", port,
                     model[node].arrive_vc[port], model[node].arrive_flit[port].head,
                     model[node].arrive_flit[port].tail, model[node].arrive_flit[port].packet);
          end
          if (model[node].credit_in[port] != '0) $display("  credit on %0d: %b", port, model[node].credit_in[port]);
        end
      end
      model[node].step();
      if (model[node].errors.size() != 0) fail(model[node].errors[0]);
    end
  endfunction

  // Ejector credits: full rate unless held, or random rates in the random tests
  function automatic void eject_credit(int node);
    /*verilator no_inline_task*/
    logic [NumVcs-1:0] credit;
    credit = '0;
    if (backpressure != 0 && cycle >= ej_rate_until[node]) begin
      case ($urandom_range(3))
        0: ej_rate[node] = 100;
        1: ej_rate[node] = 60;
        2: ej_rate[node] = 30;
        default: ej_rate[node] = 5;
      endcase
      ej_rate_until[node] = cycle + $urandom_range(400, 50);
    end
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (ej_fill[node][vc] == 0 || ej_hold[node][vc]) continue;
      if (ej_odd_only[node][vc] && cycle % 2 == 0) continue;
      if (backpressure != 0 && $urandom_range(99) >= ej_rate[node]) continue;
      credit[vc] = 1'b1;
      ej_fill[node][vc]--;
    end
    ej_credit[node] <= credit;
  endfunction

  // Local link of a tile: critical first, then the bulk packet in progress,
  // then a new bulk head under the injection rules of the tile
  function automatic bit can_continue(int node, int vc);
    return inj_busy[node][vc] && inj_credit[node][vc] > 0;
  endfunction

  function automatic bit can_start(int node, int vc);
    return !inj_busy[node][vc] && stream[node][vc].size() != 0 && inj_credit[node][vc] == Depth;
  endfunction

  function automatic void inject(int node);
    /*verilator no_inline_task*/
    gx_flit_ctl_t ctl;
    payload_t word;
    packet_t packet;
    logic [7:0] eligible;
    bit start_request;
    bit start_response;
    int vc;

    for (int credit_vc = 0; credit_vc < NumVcs; credit_vc++) begin
      if (!inj_rev[node].credit[credit_vc]) continue;
      inj_credit[node][credit_vc]++;
      if (inj_credit[node][credit_vc] > Depth) begin
        fail($sformatf("node %0d vc %0d: local input returned more than %0d credits", node,
                       credit_vc, Depth));
      end
    end

    vc = -1;
    eligible = '0;
    for (int critical = 0; critical < NumVcs; critical += 2) begin
      eligible[critical] = can_continue(node, critical) || can_start(node, critical);
    end
    if (eligible != '0) begin
      vc = round_robin(inj_critical_last[node], NumVcs, eligible);
      inj_critical_last[node] = vc;
    end else if (can_continue(node, 3)) begin
      vc = 3;
    end else if (can_continue(node, 1)) begin
      vc = 1;
    end else begin
      start_request = can_start(node, 1) && !inj_busy[node][3];
      start_response = can_start(node, 3)
          && (!inj_busy[node][1] || inj_credit[node][1] == 0);
      // The order between two new bulk heads is free, so alternate
      if (start_request && start_response) vc = inj_bulk_last[node] == 1 ? 3 : 1;
      else if (start_request) vc = 1;
      else if (start_response) vc = 3;
      if (vc >= 0) inj_bulk_last[node] = vc;
    end

    ctl = '0;
    word = '0;
    if (vc >= 0) begin
      if (!inj_busy[node][vc]) begin
        inj_packet[node][vc] = stream[node][vc].pop_front();
        inj_busy[node][vc] = 1;
        inj_index[node][vc] = 0;
        packet = packets[inj_packet[node][vc]];
        expected[packet.src][packet.dst][vc].push_back(packet.id);
      end
      packet = packets[inj_packet[node][vc]];
      ctl.valid = 1'b1;
      ctl.vc = gx_vc_t'(vc);
      ctl.head = inj_index[node][vc] == 0;
      ctl.tail = inj_index[node][vc] == packet.len - 1;
      word = ctl.head ? packet.head : body_payload(packet.id, inj_index[node][vc]);
      inj_credit[node][vc]--;
      inj_index[node][vc]++;
      if (ctl.tail) inj_busy[node][vc] = 0;
    end
    inj_ctl[node] <= ctl;
    inj_payload[node] <= word;
  endfunction

  // Traffic
  function automatic int random_length();
    int pick;
    pick = $urandom_range(99);
    if (pick < 20) return 1;
    if (pick < 45) return MaxPacketFlits;
    return $urandom_range(MaxPacketFlits - 1, 2);
  endfunction

  // Open-loop bulk sources, a 17-flit packet with probability load/17 a cycle
  function automatic void generate_bulk();
    longint id;
    int dst;
    for (int node = 0; node < NumNodes; node++) begin
      if ($urandom_range(MaxPacketFlits * 1000 - 1) >= load_permille) continue;
      dst = (node + 1 + $urandom_range(NumNodes - 2)) % NumNodes;
      id = send(node, dst, $urandom_range(1) ? 3 : 1, MaxPacketFlits);
      if (measuring) begin
        packets[id].measured = 1;
        measured_left++;
      end
    end
  endfunction

  function automatic int random_vc();
    return bulk_only ? 2 * $urandom_range(1) + 1 : $urandom_range(NumVcs - 1);
  endfunction

  // Every length, on every VC or on the bulk VCs, for the random tests
  function automatic void generate_mixed();
    for (int node = 0; node < NumNodes; node++) begin
      if (generated[node] >= packets_per_node) continue;
      if ($urandom_range(8999) >= load_permille) continue;
      void'(send(node, $urandom_range(NumNodes - 1), random_vc(), random_length()));
      generated[node]++;
    end
  endfunction

  function automatic longint outstanding();
    /*verilator no_inline_task*/
    longint count;
    count = 0;
    for (int node = 0; node < NumNodes; node++) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        count += stream[node][vc].size() + inj_busy[node][vc];
        for (int dst = 0; dst < NumNodes; dst++) count += expected[node][dst][vc].size();
      end
    end
    return count;
  endfunction

  function automatic bit delivered_packet(longint id);
    packet_t packet;
    packet = packets[id];
    return tail_on(id, packet.dst, Local) >= 0;
  endfunction

  // Link attribution of the cycle just sampled
  function automatic void attribute_links();
    gx_attrib_packet_t packet;
    for (int node = 0; node < NumNodes; node++) begin
      attrib.inj_ctl[node] = inj_ctl[node];
      attrib.inj_payload[node] = inj_payload[node];
      attrib.inj_credit_in[node] = inj_rev[node].credit;
      for (int port = 0; port < NumPorts; port++) begin
        attrib.out_ctl[node][port] = dut.link_ctl[node][port];
        attrib.out_payload[node][port] = dut.link_payload[node][port];
        attrib.out_credit_in[node][port] = dut.link_rev[node][port].credit;
        attrib.anchored[node][port] = dut.link_anchored[node][port];
      end
    end
    attrib.step();
    if (attrib.errors.size() != 0) fail(attrib.errors[0]);
    while (attrib.finished.size() != 0) begin
      packet = attrib.finished.pop_front();
      if (!packets.exists(packet.address) || !packets[packet.address].measured) continue;
      if (packet.len != MaxPacketFlits) continue;
      attrib.account(packet, 19);
      if (packet.eject_tail - packet.eject_head > 19) begin
        attrib_text[packet.address] = attrib.describe(packet);
      end
    end
  endfunction

  // One clock cycle, sampled at the rising edge
  bit env_active;

  task automatic step();
    /*verilator no_inline_task*/
    @(posedge clk);
    cycle++;
    if (cycle > max_cycles) fail($sformatf("cycle watchdog: %0d cycles", max_cycles));
    if (!rst_n) begin
      check_quiet();
      clear_monitors();
      attrib.reset();
      request_trace.push_back('0);
    end else begin
      compare_models();
      monitor_links();
      for (int node = 0; node < NumNodes; node++) eject_arrival(node);
      attribute_links();
      step_models();
      if (outstanding() != 0 && cycle - last_eject_cycle > stall_limit) begin
        fail($sformatf("no flit ejected for %0d cycles, %0d packets outstanding", stall_limit,
                       outstanding()));
      end
    end
    if (!env_active) begin
      inj_ctl <= '0;
      inj_payload <= '0;
      ej_credit <= '0;
      return;
    end
    if (generating && test_name == "target") generate_bulk();
    if (generating && test_name != "target") generate_mixed();
    for (int node = 0; node < NumNodes; node++) begin
      eject_credit(node);
      inject(node);
    end
  endtask

  // Asynchronous reset in mid-cycle, held for some cycles
  task automatic assert_reset(int hold_cycles);
    #1;
    rst_n = 1'b0;
    env_active = 0;
    clear_environment();
    repeat (hold_cycles) step();
  endtask

  // Release in mid-cycle: whatever is queued now is presented in the first
  // cycle after the reset, which is the cycle after this task returns
  task automatic release_reset();
    env_active = 1;
    step();
    @(negedge clk);
    rst_n = 1'b1;
    last_eject_cycle = cycle;
  endtask

  task automatic apply_reset(int hold_cycles, bit first_flits);
    assert_reset(hold_cycles);
    if (first_flits) begin
      for (int node = 0; node < NumNodes; node++) begin
        void'(send(node, $urandom_range(NumNodes - 1), random_vc(), random_length()));
      end
    end
    release_reset();
  endtask

  function automatic bit network_idle();
    /*verilator no_inline_task*/
    if (outstanding() != 0) return 0;
    for (int node = 0; node < NumNodes; node++) begin
      if (!model[node].idle()) return 0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (ej_fill[node][vc] != 0 || inj_credit[node][vc] != Depth) return 0;
        for (int port = 0; port < NumPorts; port++) begin
          if (link_count[node][port][vc] != Depth) return 0;
        end
      end
    end
    return 1;
  endfunction

  function automatic void check_idle(string phase);
    /*verilator no_inline_task*/
    if (!network_idle()) fail($sformatf("%s: network not idle", phase));
    if (request_trace[cycle] != '0) fail($sformatf("%s: anchor request still raised", phase));
    for (int node = 0; node < NumNodes; node++) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (ej_open[node][vc]) fail($sformatf("%s: node %0d vc %0d packet open", phase, node, vc));
        for (int port = 0; port < NumPorts; port++) begin
          if (link_open[node][port][vc]) begin
            fail($sformatf("%s: node %0d port %0d vc %0d packet open", phase, node, port, vc));
          end
        end
      end
    end
  endfunction

  task automatic drain(string phase, longint limit);
    longint start;
    start = cycle;
    generating = 0;
    while (!network_idle()) begin
      step();
      if (cycle - start > limit) begin
        fail($sformatf("%s: not drained after %0d cycles, %0d packets outstanding", phase, limit,
                       outstanding()));
      end
    end
    repeat (6) step();
    check_idle(phase);
  endtask

  task automatic run_for(longint cycles);
    repeat (cycles) step();
  endtask

  // Settings take effect in the cycle after the call
  function automatic longint set_enable(int node, int port, bit value);
    anchor_en[node][port] <= value;
    return cycle + 1;
  endfunction

  function automatic longint set_all_enables(bit value);
    anchor_en <= value ? '1 : '0;
    return cycle + 1;
  endfunction

  function automatic void set_timeout(int value);
    anchor_timeout <= AnchorTimeoutWidth'(value);
  endfunction

  // Routers of the XY path and the output port taken at each
  function automatic void path_of(int src, int dst, ref int routers[$], ref int ports[$]);
    int node;
    node = src;
    routers.delete();
    ports.delete();
    forever begin
      routers.push_back(node);
      ports.push_back(route_port(node, dst));
      if (ports[$] == Local) break;
      node = next_node(node, ports[$]);
    end
  endfunction

  // Request wire and tail arrival of router `hop` on a packet's path
  function automatic int hop_input(int routers[$], int ports[$], int hop);
    return hop == 0 ? Local : opposite(ports[hop-1]);
  endfunction

  function automatic longint tail_into(longint id, int routers[$], int ports[$], int hop);
    return hop == 0 ? tail_on(id, routers[0], Inject) : tail_on(id, routers[hop-1], ports[hop-1]);
  endfunction

  function automatic void expect_wire(longint from, longint to, int node, int port, int bulk,
                                      longint rise, longint fall, string what);
    bit want;
    for (longint when = from; when <= to; when++) begin
      want = when >= rise && when < fall;
      if (request_at(when, node, port, bulk) != want) begin
        fail($sformatf("%s: anchor_req[%0d] into router %0d port %0d is %0d in cycle %0d, expected high in [%0d, %0d)",
                       what, bulk, node, port, !want, when, rise, fall));
      end
    end
  endfunction

  // A packet alone on its path: the request into router j rises at h + 1 + n - j,
  // one hop a cycle back from the ejection at h, and falls two cycles after the
  // tail crossed the link into router j. Where the tail got there first, none.
  // Alone, its flits also leave one a cycle.
  function automatic void check_chain(longint id, string what, bit alone = 1);
    packet_t packet;
    int routers[$];
    int ports[$];
    int last;
    longint head;
    longint start;
    longint stop;
    longint rise;
    longint fall;
    packet = packets[id];
    path_of(packet.src, packet.dst, routers, ports);
    last = routers.size() - 1;
    head = head_on(id, packet.dst, Local);
    start = head_on(id, packet.src, Inject);
    stop = tail_on(id, packet.dst, Local) + 4;
    if (head < 0 || start < 0 || stop < 4) fail($sformatf("%s: packet %0d not delivered", what, id));
    if (alone && stop - 4 - head != packet.len - 1) begin
      fail($sformatf("%s: packet %0d took %0d cycles head to tail, expected %0d", what, id,
                     stop - 4 - head, packet.len - 1));
    end
    for (int hop = 0; hop <= last; hop++) begin
      rise = head + last - hop;
      fall = tail_into(id, routers, ports, hop) + 2;
      expect_wire(start, stop, routers[hop], hop_input(routers, ports, hop), packet.vc >> 1, rise,
                  fall, what);
    end
  endfunction

  // First cycle in [from, to] with the request wire at value, or -1
  function automatic longint first_request(longint from, longint to, int node, int port,
                                           int bulk, bit value);
    for (longint when = from; when <= to; when++) begin
      if (request_at(when, node, port, bulk) == value) return when;
    end
    return -1;
  endfunction

  task automatic wait_delivered(longint id, longint limit, string what);
    longint start;
    start = cycle;
    while (!delivered_packet(id)) begin
      step();
      if (cycle - start > limit) fail($sformatf("%s: packet %0d not delivered in %0d cycles", what, id, limit));
    end
  endtask

  task automatic wait_request(int node, int port, int bulk, bit value, longint limit, string what);
    longint start;
    start = cycle;
    while (request_now(node, port, bulk) != value) begin
      step();
      if (cycle - start > limit) fail($sformatf("%s: waited %0d cycles for anchor_req[%0d] into router %0d port %0d to be %0d",
                                                what, limit, bulk, node, port, value));
    end
  endtask

  // Step until the cycle just sampled is `when`
  task automatic run_to(longint when);
    while (cycle < when) step();
  endtask

  // Queue a packet so that an idle interface presents its head in cycle `when`
  task automatic send_at(longint when, int src, int dst, int vc, int len, output longint id);
    if (cycle > when - 2) fail($sformatf("cannot present a head in cycle %0d from cycle %0d", when, cycle));
    run_to(when - 2);
    id = send(src, dst, vc, len);
  endtask

  // Credit counter of an output VC as the router holds it in the cycle just
  // sampled: a credit pulse counts from the next cycle
  function automatic int counter_now(int node, int port, int vc);
    gx_link_rev_t reverse;
    reverse = dut.link_rev[node][port];
    return link_count[node][port][vc] - int'(reverse.credit[vc]);
  endfunction

  // Chains on idle paths: rows, the longest path, and four disjoint paths at once
  task automatic test_chain();
    longint id;
    longint group[$];
    for (int vc = 1; vc < NumVcs; vc += 2) begin
      foreach (group[index]) group.delete();
      for (int len = 1; len <= MaxPacketFlits; len += 8) begin
        id = send(0, 3, vc, len);
        drain("chain row", 500);
        check_chain(id, $sformatf("row, vc %0d, %0d flits", vc, len));
      end
      id = send(0, NumNodes - 1, vc, MaxPacketFlits);
      drain("chain corner", 500);
      check_chain(id, $sformatf("corner to corner, vc %0d", vc));
      id = send(NumNodes - 1, 0, vc, MaxPacketFlits);
      drain("chain corner back", 500);
      check_chain(id, $sformatf("corner to corner back, vc %0d", vc));
    end

    group.push_back(send(4, 7, 3, MaxPacketFlits));
    group.push_back(send(11, 8, 1, MaxPacketFlits));
    group.push_back(send(13, 1, 3, MaxPacketFlits));
    group.push_back(send(2, 14, 1, MaxPacketFlits));
    drain("chain disjoint", 500);
    foreach (group[index]) check_chain(group[index], $sformatf("disjoint path %0d", index));
    $display("chain: every request rose one hop a cycle back from the ejection port and fell two cycles after its tail");
  endtask

  // Request meets the departing tail: lengths put the meeting at N1 east (8 flits)
  // and N0 east (11 flits) of a row, then a critical flit holds the tail back
  task automatic test_tail_race();
    int routers[$];
    int ports[$];
    int met[NumNodes];
    longint id;
    longint critical;
    longint head;
    longint arrival;
    longint start;
    longint reach;
    int last;

    foreach (met[index]) met[index] = 0;
    path_of(0, 3, routers, ports);
    last = routers.size() - 1;
    for (int vc = 1; vc < NumVcs; vc += 2) begin
      for (int len = 6; len <= 12; len++) begin
        id = send(0, 3, vc, len);
        drain("tail race", 500);
        check_chain(id, $sformatf("tail race, vc %0d, %0d flits", vc, len));
        head = head_on(id, 3, Local);
        for (int hop = 0; hop < last; hop++) begin
          arrival = head + last - hop - 1;
          if (!request_at(arrival, routers[hop+1], hop_input(routers, ports, hop + 1), vc >> 1)) continue;
          if (arrival != tail_on(id, routers[hop], ports[hop]) - 1) continue;
          met[routers[hop]]++;
          $display("tail race: vc %0d, %0d flits, request reached router %0d in cycle %0d as the tail left, no request further up",
                   vc, len, routers[hop], arrival);
        end
      end
    end
    if (met[1] < 2 || met[0] < 2) begin
      fail($sformatf("tail race: request met the departing tail %0d times at N1 east and %0d at N0 east, expected 2 each",
                     met[1], met[0]));
    end

    // The tail is the candidate at N1 east in the request's cycle but loses to a
    // critical head, then goes in the next cycle while the request is still high
    id = send(0, 3, 1, 7);
    step();
    start = cycle + 1;
    send_at(start + 8, 1, 2, 0, 1, critical);
    drain("tail race critical", 500);
    check_chain(id, "tail race behind a critical flit", 0);
    reach = first_request(start, start + 40, 2, West, 0, 1);
    if (reach < 0 || head_on(critical, 1, East) != reach + 1 || tail_on(id, 1, East) != reach + 2) begin
      fail($sformatf("tail race: request into N2 at %0d, critical flit on N1 east at %0d, tail at %0d, expected %0d and %0d",
                     reach, head_on(critical, 1, East), tail_on(id, 1, East), reach + 1, reach + 2));
    end
    if (first_request(start, cycle, 1, West, 0, 1) >= 0 || first_request(start, cycle, 0, Local, 0, 1) >= 0) begin
      fail("tail race: a request went upstream of N1 after meeting the tail");
    end
    $display("tail race: request met the tail behind a critical flit in cycles %0d and %0d, ignored both times",
             reach, reach + 1);
  endtask

  // Two packets on two shared links whose round robin favours opposite VCs,
  // then the split states of the opposite order, reached by a release
  task automatic test_opposite();
    longint prime;
    longint a;
    longint b;
    longint enable_cycle;
    longint disable_cycle;
    longint start;
    longint fall;
    longint rise;
    int overlap;

    // Phase 1: N1 east and N2 local anchored VC 1 last, N2 east has anchored nothing
    prime = send(1, 2, 1, MaxPacketFlits);
    drain("opposite prime", 500);
    check_chain(prime, "opposite prime");
    // One-flit critical packets from N0 leave gaps in A, so that B's head reaches N1 east
    // and N2 east while A is in progress there, since body flits go before new heads.
    void'(set_enable(2, East, 0));
    start = cycle;
    for (int index = 0; index < 8; index++) void'(send(0, 1, 0, 1));
    a = send(0, 3, 1, MaxPacketFlits);
    while (head_on(a, 1, East) < 0) begin
      step();
      if (cycle - start > 100) fail("opposite: A never reached N1 east");
    end
    b = send(1, 7, 3, MaxPacketFlits);
    while (!(request_now(3, West, 0) && request_now(3, West, 1))) begin
      step();
      if (cycle - start > 100) fail("opposite: both requests never reached N2 east");
    end
    enable_cycle = set_enable(2, East, 1);
    run_to(enable_cycle + 2);
    if (tail_on(a, 1, East) >= 0 || tail_on(b, 1, East) >= 0) begin
      fail("opposite: a tail left N1 east before the anchors were requested");
    end
    // VC 1 follows LastAnchor VC 3 at N2 east, so A wins it and only A goes on to N1
    if (!request_at(enable_cycle + 1, 2, West, 0) || request_at(enable_cycle + 1, 2, West, 1)) begin
      fail($sformatf("opposite: N2 east should anchor A alone in cycle %0d", enable_cycle));
    end
    if (!request_at(enable_cycle + 2, 1, West, 0) || request_at(enable_cycle + 2, 1, Local, 1)) begin
      fail($sformatf("opposite: N1 east should anchor A in cycle %0d although its round robin favours VC 3",
                     enable_cycle + 1));
    end
    drain("opposite simultaneous", 500);
    fall = tail_on(a, 2, East);
    if (first_request(enable_cycle + 1, fall, 2, West, 1, 1) >= 0) begin
      fail("opposite: B was requested upstream of N2 east while A held it");
    end
    $display("opposite: requests met at N2 east in cycle %0d, A anchored both shared links, B after A's tail (cycle %0d)",
             enable_cycle, fall);

    // Phase 2: B holds N2 local and N1 east and stalls, A passes it; a one-cycle
    // disable at N2 local hands that port to A, which then requests N1 east held by B
    set_timeout(255);
    ej_hold[2][3] = 1;
    b = send(1, 2, 3, MaxPacketFlits);
    wait_request(1, Local, 1, 1, 100, "opposite split by disable");
    a = send(0, 2, 1, MaxPacketFlits);
    start = cycle;
    while (head_on(a, 2, Local) < 0) begin
      step();
      if (cycle - start > 200) fail("opposite: A never reached N2 local");
    end
    run_for(2);
    disable_cycle = set_enable(2, Local, 0);
    step();
    enable_cycle = set_enable(2, Local, 1);
    run_to(enable_cycle + 3);
    if (request_at(disable_cycle + 1, 2, West, 1) || !request_at(enable_cycle + 1, 2, West, 0)
        || request_at(enable_cycle + 1, 2, West, 1)) begin
      fail($sformatf("opposite: N2 local should drop B in cycle %0d and anchor A in cycle %0d",
                     disable_cycle, enable_cycle));
    end
    overlap = 0;
    for (longint when = enable_cycle; when <= cycle; when++) begin
      overlap += request_at(when, 2, West, 0) && request_at(when, 1, Local, 1);
    end
    if (overlap == 0) fail("opposite: A never held N2 local while B held N1 east");
    wait_delivered(a, 200, "opposite split by disable");
    if (first_request(start, cycle, 1, West, 0, 1) >= 0) begin
      fail("opposite: N1 east anchored A while B held it");
    end
    ej_hold[2][3] = 0;
    drain("opposite split by disable", 500);
    $display("opposite: A held N2 local and requested N1 east held by B for %0d cycles, both delivered",
             overlap);

    // Phase 3: A stalls at N2 local and times out there first, B takes N2 local
    // and requests N1 east, which A holds until it times out too
    set_timeout(8);
    ej_hold[2][1] = 1;
    a = send(0, 2, 1, MaxPacketFlits);
    step();
    start = cycle + 1;
    send_at(start + 8, 1, 2, 3, MaxPacketFlits, b);
    run_to(start + 40);
    overlap = 0;
    for (longint when = start; when <= cycle; when++) begin
      overlap += request_at(when, 2, West, 1) && request_at(when, 1, West, 0);
    end
    if (overlap == 0) fail("opposite: B never held N2 local while A held N1 east");
    rise = first_request(start, cycle, 1, West, 0, 1);
    fall = rise < 0 ? -1 : first_request(rise, cycle, 1, West, 0, 0);
    rise = first_request(start, cycle, 1, Local, 1, 1);
    if (rise != fall + 1) begin
      fail($sformatf("opposite: B should anchor N1 east the cycle after A's timeout there (A's request fell in %0d, B's rose in %0d)",
                     fall, rise));
    end
    ej_hold[2][1] = 0;
    drain("opposite split by timeout", 500);
    $display("opposite: B held N2 local and requested N1 east held by A for %0d cycles, got it after A's timeout",
             overlap);
  endtask

  // Anchored packet whose ejector withholds credits, with traffic beside it
  task automatic stall_case(int timeout, string what);
    longint a;
    longint b;
    longint c;
    longint head;
    longint zero_local;
    longint zero_east;
    longint start;
    int limit;

    limit = timeout < 1 ? 1 : timeout;
    set_timeout(timeout);
    step();
    a = send(0, 3, 1, MaxPacketFlits);
    start = cycle;
    while (head_on(a, 3, Local) < 0) begin
      step();
      if (cycle - start > 100) fail($sformatf("%s: head never ejected", what));
    end
    head = head_on(a, 3, Local);
    ej_hold[3][1] = 1;
    b = send(2, 3, 3, MaxPacketFlits);
    c = send(0, 7, 3, MaxPacketFlits);

    zero_local = -1;
    zero_east = -1;
    while (!(delivered_packet(b) && delivered_packet(c)) || cycle < head + 6 * limit + 40) begin
      step();
      if (zero_local < 0 && counter_now(3, Local, 1) == 0) zero_local = cycle;
      if (zero_east < 0 && counter_now(2, East, 1) == 0) zero_east = cycle;
      if (cycle - head > 1000) fail($sformatf("%s: traffic beside the stalled packet stopped", what));
    end
    if (delivered_packet(a)) fail($sformatf("%s: held packet delivered", what));
    if (zero_local < 0 || zero_east < 0) fail($sformatf("%s: credits never ran out", what));

    // Released after max(AnchorTimeout, 1) stalled cycles at each hop
    expect_wire(head, cycle, 3, West, 0, head, zero_local + limit, {what, " N3 local"});
    expect_wire(zero_east - 1, cycle, 2, West, 0, zero_east - 1, zero_east + limit,
                {what, " N2 east"});

    // Not anchored again on those ports once credits return
    ej_hold[3][1] = 0;
    start = cycle;
    drain(what, 500);
    expect_wire(start, cycle, 3, West, 0, 0, 0, {what, " N3 local after the stall"});
    expect_wire(start, cycle, 2, West, 0, 0, 0, {what, " N2 east after the stall"});
    $display("%s: N3 local released %0d cycles after its credits ran out in cycle %0d, N2 east %0d after cycle %0d, other packets delivered during the stall",
             what, limit, zero_local, limit, zero_east);

    a = send(0, 3, 1, MaxPacketFlits);
    drain(what, 500);
    check_chain(a, {what, ", next packet"});
  endtask

  task automatic test_eject_stall();
    longint a;
    longint critical;
    longint start;
    longint head;
    int lost;

    stall_case(8, "eject stall, timeout 8");
    stall_case(0, "eject stall, timeout 0");

    // Losing to critical flits is no stall: the anchor at N3 local holds
    set_timeout(3);
    step();
    a = send(0, 3, 1, MaxPacketFlits);
    step();
    start = cycle + 1;
    send_at(start + 8, 7, 3, 0, MaxPacketFlits, critical);
    drain("eject stall, critical", 500);
    head = head_on(a, 3, Local);
    lost = 0;
    for (longint when = head; when <= tail_on(a, 3, Local); when++) begin
      lost += head_on(critical, 3, Local) <= when && when <= tail_on(critical, 3, Local);
    end
    if (lost < MaxPacketFlits) fail($sformatf("eject stall: anchored packet lost only %0d cycles to the critical packet", lost));
    expect_wire(head, cycle, 3, West, 0, head, tail_on(a, 2, East) + 2,
                "eject stall, critical flits ahead of the anchored VC");
    $display("eject stall: anchored VC lost %0d cycles in a row to critical flits and kept its anchor",
             lost);
    set_timeout(16);
  endtask

  // Enables switched while a stalled packet holds anchors on every hop
  task automatic test_toggle();
    longint a;
    longint head;
    longint off;
    longint on;

    set_timeout(255);
    ej_hold[3][1] = 1;
    a = send(0, 3, 1, MaxPacketFlits);
    wait_request(1, West, 0, 1, 100, "toggle");
    run_for(4);
    head = head_on(a, 3, Local);
    expect_wire(head, cycle, 3, West, 0, head, cycle + 1, "toggle setup N3");
    expect_wire(head, cycle, 2, West, 0, head + 1, cycle + 1, "toggle setup N2");
    expect_wire(head, cycle, 1, West, 0, head + 2, cycle + 1, "toggle setup N1");

    // A middle hop: only its own request drops, one cycle after the disable
    off = set_enable(2, East, 0);
    run_for(5);
    on = set_enable(2, East, 1);
    run_for(5);
    expect_wire(off + 1, cycle, 2, West, 0, on + 1, cycle + 1, "toggle N2 east");
    expect_wire(off, cycle, 3, West, 0, 0, cycle + 1, "toggle N2 east, N3 request");
    expect_wire(off, cycle, 1, West, 0, 0, cycle + 1, "toggle N2 east, N1 request");

    // The last hop anchors again without a request from downstream
    off = set_enable(3, Local, 0);
    run_for(5);
    on = set_enable(3, Local, 1);
    run_for(5);
    expect_wire(off + 1, cycle, 3, West, 0, on + 1, cycle + 1, "toggle N3 local");
    expect_wire(off, cycle, 2, West, 0, 0, cycle + 1, "toggle N3 local, N2 request");

    // Every port: all requests drop together and rebuild one hop a cycle
    off = set_all_enables(0);
    run_for(5);
    on = set_all_enables(1);
    run_for(6);
    expect_wire(off + 1, cycle, 3, West, 0, on + 1, cycle + 1, "toggle all, N3");
    expect_wire(off + 1, cycle, 2, West, 0, on + 2, cycle + 1, "toggle all, N2");
    expect_wire(off + 1, cycle, 1, West, 0, on + 3, cycle + 1, "toggle all, N1");

    // A one-cycle disable at N1 east
    off = set_enable(1, East, 0);
    step();
    on = set_enable(1, East, 1);
    run_for(4);
    expect_wire(off - 2, off, 1, West, 0, 0, off + 1, "toggle pulse, before");
    expect_wire(off + 1, cycle, 1, West, 0, on + 1, cycle + 1, "toggle pulse");

    ej_hold[3][1] = 0;
    drain("toggle", 500);
    set_timeout(16);
    $display("toggle: requests dropped one cycle after each disable and rose one cycle after each enable");
  endtask

  // Reset with a timed-out packet and held anchors, then traffic again
  task automatic test_reset();
    longint a;
    longint b;
    longint on;
    longint start;
    int raised;

    // A times out on its path, so N3 local last anchored VC 1 and blocks it
    set_timeout(4);
    ej_hold[3][1] = 1;
    a = send(0, 3, 1, MaxPacketFlits);
    wait_request(3, West, 0, 1, 100, "reset setup");
    wait_request(3, West, 0, 0, 100, "reset setup");
    run_for(60);
    set_timeout(255);
    ej_hold[15][3] = 1;
    ej_hold[6][3] = 1;
    void'(send(12, 15, 3, MaxPacketFlits));
    void'(send(5, 6, 3, MaxPacketFlits));
    wait_request(14, West, 1, 1, 100, "reset setup");
    wait_request(13, West, 1, 1, 100, "reset setup");
    wait_request(6, West, 1, 1, 100, "reset setup");
    $display("reset: asserted in cycle %0d with %0d packets in the mesh and anchor requests raised",
             cycle, outstanding());
    apply_reset(3, 0);
    set_timeout(16);
    run_for(4);
    check_idle("after reset");

    // Reset returned LastAnchor to VC 3 and cleared blocked: VC 1 wins N3 local
    void'(set_enable(3, Local, 0));
    a = send(0, 3, 1, MaxPacketFlits);
    b = send(2, 3, 3, MaxPacketFlits);
    start = cycle;
    while (head_on(a, 3, Local) < 0 || head_on(b, 3, Local) < 0) begin
      step();
      if (cycle - start > 100) fail("reset: heads never ejected");
    end
    on = set_enable(3, Local, 1);
    run_to(on + 1);
    if (tail_on(a, 2, East) >= 0) fail("reset: the tail of A reached N3 before the enable");
    if (!request_at(on + 1, 3, West, 0) || request_at(on + 1, 3, West, 1)) begin
      fail($sformatf("reset: N3 local should anchor VC 1 in cycle %0d", on));
    end
    drain("reset last anchor", 500);

    // Reset in mid-traffic with anchors held, bulk traffic only
    bulk_only = 1;
    packets_per_node = 1000000;
    load_permille = 500;
    generating = 1;
    start = cycle;
    do begin
      step();
      raised = 0;
      for (int bit_index = 0; bit_index < NumNodes * NumPorts * NumBulkVcs; bit_index++) begin
        raised += request_trace[cycle][bit_index];
      end
      if (cycle - start > 3000) fail("reset: no anchors held in traffic");
    end while (cycle - start < 300 || raised < 3);
    $display("reset: asserted in traffic in cycle %0d with %0d anchor requests raised", cycle,
             raised);
    apply_reset(2, 1);
    if (!inj_ctl[0].valid) fail("reset: no flit presented in the first cycle after reset");
    run_for(300);
    drain("reset in traffic", 5000);
    $display("reset: idle in reset, first-cycle flits taken and every packet after it delivered");
  endtask

  // Cases of the anchor protocol model: A is VC 1 from N0 to N2, B is VC 3 from
  // N1 to N2, c0 is the cycle A's head is presented, and a port that sends a
  // flit in cycle n puts it on the link in n + 1.
  task automatic test_model_case(int number);
    longint a;
    longint b;
    longint c0;
    longint end_cycle;
    longint enable_cycle;
    longint zero_east;
    longint zero_first;
    longint ejected;
    logic [NumNodes*NumPorts*NumBulkVcs-1:0] earlier[$];
    int wire_node[5];
    int wire_port[5];
    int wire_bulk[5];

    set_timeout(2);
    case (number)
      1: begin
        c0 = cycle + 3;
        send_at(c0, 0, 2, 1, MaxPacketFlits, a);
        drain("ANC-1", 500);
        end_cycle = cycle;
        if (head_on(a, 2, Local) != c0 + 6 || tail_on(a, 0, East) != c0 + 18
            || tail_on(a, 1, East) != c0 + 20 || tail_on(a, 2, Local) != c0 + 22) begin
          fail($sformatf("ANC-1: head sent by N2 local in c%0d, tails by N0 east c%0d, N1 east c%0d, N2 local c%0d; expected c5, c17, c19, c21",
                         head_on(a, 2, Local) - 1 - c0, tail_on(a, 0, East) - 1 - c0,
                         tail_on(a, 1, East) - 1 - c0, tail_on(a, 2, Local) - 1 - c0));
        end
        expect_wire(c0, end_cycle, 2, West, 0, c0 + 6, c0 + 22, "ANC-1 N2 local anchors in c5");
        expect_wire(c0, end_cycle, 1, West, 0, c0 + 7, c0 + 20, "ANC-1 N1 east anchors in c6, low in c20");
        expect_wire(c0, end_cycle, 0, Local, 0, c0 + 8, c0 + 18, "ANC-1 N0 east anchors in c7");
      end

      2: begin
        c0 = cycle + 3;
        send_at(c0, 0, 2, 1, 4, a);
        drain("ANC-2", 500);
        end_cycle = cycle;
        if (tail_on(a, 1, East) != c0 + 7 || tail_on(a, 2, Local) != c0 + 9) begin
          fail("ANC-2: tail not sent by N1 east in c6 and N2 local in c8");
        end
        expect_wire(c0, end_cycle, 2, West, 0, c0 + 6, c0 + 9, "ANC-2 N2 local");
        expect_wire(c0, end_cycle, 1, West, 0, 0, 0, "ANC-2 N1 east never anchors");
        expect_wire(c0, end_cycle, 0, Local, 0, 0, 0, "ANC-2 N0 east never anchors");
      end

      3: begin
        ej_hold[2][1] = 1;
        c0 = cycle + 3;
        send_at(c0, 0, 2, 1, MaxPacketFlits, a);
        ejected = flits_ejected;
        zero_east = -1;
        zero_first = -1;
        while (cycle < c0 + 38) begin
          step();
          if (zero_east < 0 && counter_now(1, East, 1) == 0) zero_east = cycle;
          if (zero_first < 0 && counter_now(0, East, 1) == 0) zero_first = cycle;
        end
        ej_hold[2][1] = 0;
        if (flits_ejected - ejected != Depth) begin
          fail($sformatf("ANC-3: %0d flits ejected before c40, expected %0d", flits_ejected - ejected, Depth));
        end
        drain("ANC-3", 500);
        end_cycle = cycle;
        if (zero_east < 0 || zero_first < 0) fail("ANC-3: upstream credits never ran out");
        expect_wire(c0, end_cycle, 2, West, 0, c0 + 6, c0 + 11,
                    "ANC-3 N2 local releases at the end of c10");
        expect_wire(c0, end_cycle, 1, West, 0, c0 + 7, zero_east + 2,
                    "ANC-3 N1 east releases after two cycles without a credit");
        expect_wire(c0, end_cycle, 0, Local, 0, c0 + 8, zero_first + 2,
                    "ANC-3 N0 east releases after two cycles without a credit");
        $display("ANC-3: credits ran out at N1 east in c%0d and N0 east in c%0d", zero_east - c0,
                 zero_first - c0);
      end

      4: begin
        set_timeout(255);
        ej_hold[2][3] = 1;
        c0 = cycle + 3;
        send_at(c0, 0, 2, 1, MaxPacketFlits, a);
        b = send(1, 2, 3, MaxPacketFlits);
        run_to(c0 + 4);
        void'(set_enable(2, Local, 0));
        while (head_on(a, 2, Local) < 0) begin
          step();
          if (cycle > c0 + 200) fail("ANC-4: N2 local never sent A's head");
        end
        // The head is seen on the link a cycle after it was sent, so the
        // enable comes one cycle later than the earliest the case allows
        enable_cycle = set_enable(2, Local, 1);
        wait_delivered(a, 300, "ANC-4");
        end_cycle = cycle;
        expect_wire(c0, enable_cycle, 2, West, 1, c0 + 4, c0 + 6,
                    "ANC-4 N2 local anchors B in c3 and releases it in c5");
        expect_wire(c0, end_cycle, 1, Local, 1, c0 + 5, end_cycle + 1,
                    "ANC-4 N1 east anchors B in c4 and keeps it");
        expect_wire(enable_cycle, end_cycle, 2, West, 1, 0, 0, "ANC-4 B not anchored at N2 local while A holds it");
        if (!request_at(enable_cycle + 1, 2, West, 0)) begin
          fail("ANC-4: N2 local does not anchor A in the cycle anchor_en is high");
        end
        expect_wire(c0, end_cycle, 1, West, 0, 0, 0, "ANC-4 N1 east never anchors A while B holds it");
        ej_hold[2][3] = 0;
        drain("ANC-4", 500);
      end

      5: begin
        c0 = cycle + 3;
        send_at(c0, 0, 2, 1, MaxPacketFlits, a);
        run_to(c0 + 9);
        void'(set_enable(1, East, 0));
        step();
        void'(set_enable(1, East, 1));
        drain("ANC-5", 500);
        end_cycle = cycle;
        expect_wire(c0, end_cycle, 2, West, 0, c0 + 6, c0 + 22, "ANC-5 N2 local unaffected");
        expect_wire(c0, c0 + 10, 1, West, 0, c0 + 7, c0 + 11, "ANC-5 N1 east released in c10");
        expect_wire(c0 + 11, end_cycle, 1, West, 0, c0 + 12, c0 + 20, "ANC-5 N1 east anchors again in c11");
        expect_wire(c0, end_cycle, 0, Local, 0, c0 + 8, c0 + 18, "ANC-5 N0 east keeps its anchor");

        c0 = cycle + 3;
        send_at(c0, 0, 2, 1, MaxPacketFlits, a);
        run_to(c0 + 6);
        void'(set_enable(2, Local, 0));
        step();
        void'(set_enable(2, Local, 1));
        drain("ANC-5 second run", 500);
        end_cycle = cycle;
        expect_wire(c0, c0 + 7, 2, West, 0, c0 + 6, c0 + 8, "ANC-5 N2 local released in c7");
        expect_wire(c0 + 8, end_cycle, 2, West, 0, c0 + 9, c0 + 22, "ANC-5 N2 local anchors again in c8");
        expect_wire(c0, end_cycle, 1, West, 0, c0 + 7, c0 + 20, "ANC-5 N1 east anchors in c6");
        expect_wire(c0, end_cycle, 0, Local, 0, c0 + 8, c0 + 18, "ANC-5 N0 east anchors in c7");
      end

      6: begin
        wire_node = '{2, 2, 1, 1, 0};
        wire_port = '{West, West, West, Local, Local};
        wire_bulk = '{0, 1, 0, 1, 0};
        c0 = cycle + 3;
        send_at(c0, 0, 2, 1, MaxPacketFlits, a);
        b = send(1, 2, 3, MaxPacketFlits);
        run_to(c0 + 8);
        if (!request_now(1, Local, 1) || !request_now(2, West, 1)) begin
          fail("ANC-6: N2 local and N1 east hold no anchors before the reset");
        end
        for (int offset = 0; offset <= 8; offset++) earlier.push_back(request_trace[c0 + offset]);
        assert_reset(3);
        a = send(0, 2, 1, MaxPacketFlits);
        b = send(1, 2, 3, MaxPacketFlits);
        release_reset();
        c0 = cycle + 1;
        drain("ANC-6", 500);
        for (int offset = 0; offset <= 8; offset++) begin
          for (int index = 0; index < 5; index++) begin
            if (request_at(c0 + offset, wire_node[index], wire_port[index], wire_bulk[index])
                != earlier[offset][trace_bit(wire_node[index], wire_port[index], wire_bulk[index])]) begin
              fail($sformatf("ANC-6: anchor_req[%0d] into router %0d port %0d differs in c%0d from the run before the reset",
                             wire_bulk[index], wire_node[index], wire_port[index], offset));
            end
          end
        end
      end

      7: begin
        set_timeout(255);
        assert_reset(2);
        anchor_en[2][Local] <= 1'b0;
        release_reset();
        c0 = cycle + 3;
        send_at(c0, 0, 2, 1, MaxPacketFlits, a);
        b = send(1, 2, 3, MaxPacketFlits);
        while (head_on(a, 2, Local) < 0 || head_on(b, 2, Local) < 0) begin
          step();
          if (cycle > c0 + 200) fail("ANC-7: N2 local never sent both heads");
        end
        enable_cycle = set_enable(2, Local, 1);
        drain("ANC-7", 500);
        end_cycle = tail_on(a, 2, Local);
        if (end_cycle <= enable_cycle) fail("ANC-7: A left before the enable");
        expect_wire(enable_cycle, end_cycle, 2, West, 0, enable_cycle + 1, tail_on(a, 1, East) + 2,
                    "ANC-7 N2 local anchors VC 1 first");
        if (tail_on(b, 1, East) >= end_cycle) begin
          expect_wire(enable_cycle, end_cycle + 1, 2, West, 1, end_cycle + 1, end_cycle + 2,
                      "ANC-7 B anchored after A's tail");
        end else begin
          expect_wire(enable_cycle, end_cycle + 1, 2, West, 1, 0, 0, "ANC-7 B never requested");
        end
      end

      default: fail($sformatf("no model case %0d", number));
    endcase
    $display("ANC-%0d: every expected cycle seen", number);
  endtask

  // Both bulk VCs of one input move while critical flits take every other cycle. A
  // critical stream from N1 to N3, ejected every other cycle, shares the west input of N2
  // with a VC 1 stream from N0 and a VC 3 stream from N1.
  task automatic test_class_pointer();
    longint start;
    longint window_end;
    int moved[NumVcs];

    void'(set_all_enables(0));
    ej_odd_only[3][VcReqCrit] = 1;
    for (int index = 0; index < 60; index++) begin
      void'(send(1, 3, int'(VcReqCrit), MaxPacketFlits));
      void'(send(0, 3, int'(VcReqBulk), MaxPacketFlits));
      void'(send(1, 3, int'(VcRespBulk), MaxPacketFlits));
    end

    run_for(200);
    start = cycle;
    window_end = start + 600;
    foreach (moved[vc]) moved[vc] = 0;
    while (cycle < window_end) begin
      step();
      if (dut.link_sent_ctl[2][East].valid) moved[dut.link_sent_ctl[2][East].vc]++;
    end
    $display("class_pointer: N2 east in %0d cycles under critical load: VC 0 %0d flits, VC 1 %0d, VC 3 %0d",
             window_end - start, moved[0], moved[1], moved[3]);
    if (moved[0] < 200) fail($sformatf("class_pointer: critical stream took only %0d cycles", moved[0]));
    // Round robin inside the class gives each bulk VC half of the bulk cycles
    if (5 * moved[1] < 2 * (moved[1] + moved[3]) || 5 * moved[3] < 2 * (moved[1] + moved[3])) begin
      fail($sformatf("class_pointer: a bulk VC starved beside critical flits (VC 1 %0d, VC 3 %0d flits)",
                     moved[1], moved[3]));
    end
    drain("class_pointer", 20000);
    void'(set_all_enables(1));
  endtask

  // Mixed traffic with backpressure, every wire checked against the references
  task automatic test_random();
    int toggle;
    if (!$value$plusargs("toggle=%d", toggle)) toggle = 0;
    generating = 1;
    for (int node = 0; node < NumNodes; node++) generated[node] = 0;
    while (generating) begin
      step();
      if (toggle != 0 && cycle % toggle == 0) begin
        for (int node = 0; node < NumNodes; node++) anchor_en[node] <= NumPorts'($urandom());
      end
      generating = 0;
      for (int node = 0; node < NumNodes; node++) begin
        if (generated[node] < packets_per_node) generating = 1;
      end
    end
    anchor_en <= '1;
    drain("random", 20000);
    $display("random: %0d packets delivered", delivered);
  endtask

  // Where a late packet first spread past 19 cycles: its injection link (0),
  // a router output on its path (1 to n) or the ejection link (n + 1)
  function automatic int late_link(longint id, ref string spans);
    packet_t packet;
    int routers[$];
    int ports[$];
    int first;
    longint span;
    packet = packets[id];
    path_of(packet.src, packet.dst, routers, ports);
    first = -1;
    span = tail_on(id, packet.src, Inject) - head_on(id, packet.src, Inject);
    spans = $sformatf("inject %0d", span);
    if (span > 19) first = 0;
    foreach (routers[hop]) begin
      span = tail_on(id, routers[hop], ports[hop]) - head_on(id, routers[hop], ports[hop]);
      spans = {spans, $sformatf(", router %0d port %0d %0d", routers[hop], ports[hop], span)};
      if (span > 19 && first < 0) first = hop + 1;
    end
    return first;
  endfunction

  function automatic int late_hops(longint id);
    int routers[$];
    int ports[$];
    path_of(packets[id].src, packets[id].dst, routers, ports);
    return routers.size();
  endfunction

  // Head-to-tail cycles of 17-flit bulk packets at the offered load
  task automatic test_target();
    int spans[$];
    int on_time;
    int median;
    int percentile;
    int histogram[int];
    real share;
    real accepted;

    anchor_en <= target_anchor != 0 ? '1 : '0;
    set_timeout(16);
    backpressure = 0;
    generating = 1;
    run_for(warmup_cycles);
    measuring = 1;
    window_flits = 0;
    run_for(window_cycles);
    measuring = 0;
    accepted = real'(window_flits) / real'(NumNodes * window_cycles);
    while (measured_left > 0) begin
      step();
      if (cycle > warmup_cycles + 4 * window_cycles) begin
        fail($sformatf("target: %0d measured packets not delivered", measured_left));
      end
    end
    drain("target", 20000);

    spans = measured_spans;
    spans.sort();
    foreach (late_where[index]) late_where[index] = 0;
    foreach (measured_late[index]) begin
      int first;
      int where;
      string text;
      first = late_link(measured_late[index], text);
      if (first < 0) fail($sformatf("target: late packet %0d without a late link", measured_late[index]));
      where = first == 0 ? 0 : (first == late_hops(measured_late[index]) ? 2 : 1);
      late_where[where]++;
      $display("%s: late packet %0d from %0d to %0d vc %0d, head to tail per link: %s",
               target_name, measured_late[index], packets[measured_late[index]].src,
               packets[measured_late[index]].dst, packets[measured_late[index]].vc, text);
      if (!attrib_text.exists(measured_late[index])) begin
        fail($sformatf("target: late packet %0d has no lost cycles attributed", measured_late[index]));
      end
      $display("%s: late packet %0d lost cycles %s", target_name, measured_late[index],
               attrib_text[measured_late[index]]);
    end
    if (attrib.late != measured_late.size()) begin
      fail($sformatf("target: attribution counted %0d late packets, the scoreboard %0d", attrib.late,
                     measured_late.size()));
    end
    attrib.report(target_name);
    $display("%s: late packets first spread past 19 cycles on the injection link %0d, between routers %0d, on the ejection link %0d",
             target_name, late_where[0], late_where[1], late_where[2]);
    if (spans.size() == 0) fail("target: no packet measured");
    on_time = 0;
    foreach (spans[index]) begin
      if (spans[index] <= 19) on_time++;
      if (histogram.exists(spans[index])) histogram[spans[index]]++;
      else histogram[spans[index]] = 1;
      if (spans[index] < MaxPacketFlits - 1) fail($sformatf("target: %0d cycles head to tail", spans[index]));
    end
    share = 100.0 * real'(on_time) / real'(spans.size());
    median = spans[spans.size() / 2];
    percentile = spans[(spans.size() * 9 + 9) / 10 - 1];
    foreach (histogram[span]) begin
      $display("%s: %0d packets took %0d cycles head to tail", target_name, histogram[span], span);
    end
    $display("%s: anchoring %s, %0d-flit bulk packets at offered load %0.2f (accepted %0.3f flits per node per cycle)",
             target_name, target_anchor != 0 ? "on" : "off", MaxPacketFlits,
             real'(load_permille) / 1000.0, accepted);
    $display("%s: %0d of %0d packets (%0.1f%%) within 19 cycles head to tail, median %0d, 90th percentile %0d, %0d over",
             target_name, on_time, spans.size(), share, median, percentile, spans.size() - on_time);
    if (target_anchor != 0 && on_time * 10 < spans.size() * 9) begin
      fail($sformatf("target: %0.1f%% of packets within 19 cycles, requirement at least 90%%", share));
    end
  endtask

  // Main
  int case_number;

  initial begin
    // Released at time 0, so that the first reset is an edge from a random state
    clk = 1'b0;
    rst_n = 1'b1;
    cycle = 0;
    env_active = 0;
    generating = 0;
    measuring = 0;
    next_id = 1;
    delivered = 0;
    flits_ejected = 0;
    window_flits = 0;
    measured_left = 0;
    request_cycles = 0;
    last_eject_cycle = 0;
    inj_ctl = '0;
    inj_payload = '0;
    ej_credit = '0;
    anchor_en = '1;
    anchor_timeout = AnchorTimeoutWidth'(16);
    for (int node = 0; node < NumNodes; node++) begin
      model[node] = new(node, MeshX, MeshY, Depth);
      generated[node] = 0;
    end
    attrib = new(MeshX, MeshY, Depth);
    request_trace.delete();
    request_trace.push_back('0);

    if (!$value$plusargs("test=%s", test_name)) test_name = "chain";
    if (!$value$plusargs("target=%s", target_name)) target_name = test_name;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 50000;
    if (!$value$plusargs("stall_limit=%d", stall_limit)) stall_limit = 3000;
    if (!$value$plusargs("load=%d", load_permille)) load_permille = 400;
    if (!$value$plusargs("warmup=%d", warmup_cycles)) warmup_cycles = 2000;
    if (!$value$plusargs("window=%d", window_cycles)) window_cycles = 6000;
    if (!$value$plusargs("packets=%d", packets_per_node)) packets_per_node = 200;
    if (!$value$plusargs("anchor=%d", target_anchor)) target_anchor = 1;
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 0;
    bulk_only = $test$plusargs("bulk_only");
    if (!$value$plusargs("trace_node=%d", trace_node)) trace_node = -1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;

    if (Cfg.LinkStages != 0) fail("the reference assumes routers joined without link stages");
    if (test_name != "random" && test_name != "target" && (MeshX < 4 || MeshY < 4)) begin
      fail("directed anchoring tests run on the large build");
    end
    $display("%s: %s build, %0dx%0d, VC depth %0d, test %s", target_name, BuildName, MeshX, MeshY,
             Depth, test_name);

    apply_reset(5, 0);
    case (test_name)
      "chain": test_chain();
      "tail_race": test_tail_race();
      "opposite": test_opposite();
      "eject_stall": test_eject_stall();
      "toggle": test_toggle();
      "reset": test_reset();
      "random": test_random();
      "class_pointer": test_class_pointer();
      "target": test_target();
      "model_case": begin
        if (!$value$plusargs("case=%d", case_number)) fail("+case= missing");
        test_model_case(case_number);
      end
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    check_idle("end");
    $display("%s: %0d packets delivered, %0d flits, anchor requests raised in %0d cycles, %0d cycles",
             target_name, delivered, flits_ejected, request_cycles, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

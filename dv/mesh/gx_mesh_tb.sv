// Mesh testbench with flit injectors, ejectors, link monitors and a scoreboard
`ifndef GX_LINK_STAGES
`define GX_LINK_STAGES 0
`endif

module gx_mesh_tb;
  import gx_pkg::*;

  // Build under test
`ifdef GX_LARGE
  localparam gx_cfg_t BuildCfg = GxCfgLarge;
  localparam string BuildName = "large";
`else
  localparam gx_cfg_t BuildCfg = GxCfgSmall;
  localparam string BuildName = "small";
`endif

  localparam int unsigned LinkStages = `GX_LINK_STAGES;
`ifdef GX_VC_DEPTH
  localparam int unsigned VcDepth = `GX_VC_DEPTH;
`else
  localparam int unsigned VcDepth = 4 + 2 * LinkStages;
`endif

  function automatic gx_cfg_t with_link_stages(gx_cfg_t base, int unsigned stages,
                                               int unsigned depth);
    gx_cfg_t cfg;
    cfg = base;
    cfg.LinkStages = stages;
    cfg.VcDepth = depth;
    return cfg;
  endfunction

  localparam gx_cfg_t Cfg = with_link_stages(BuildCfg, LinkStages, VcDepth);
  localparam int MeshX = Cfg.MeshX;
  localparam int MeshY = Cfg.MeshY;
  localparam int NumNodes = MeshX * MeshY;
  localparam int PayloadWidth = gx_payload_width(Cfg);
  localparam int Depth = VcDepth;
  localparam int Local = 4;
  localparam int ClockHalf = 5;

  typedef logic [PayloadWidth-1:0] payload_t;

  typedef struct {
    int       src;
    int       dst;
    int       vc;
    int       seq;
    int       len;
    longint   inject_cycle;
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

  // Test settings
  string  traffic;
  string  target_name;
  int     anchor_mode;
  int     packets_per_node;
  int     load_permille;
  int     hotspot_permille;
  int     hotspot_node;
  int     backpressure;
  int     inject_gap_permille;
  int     reset_in_traffic;
  longint max_cycles;
  longint drain_limit;
  longint stall_limit;
  int     zero_load_vcs;
  int     bulk_only;
  longint warmup_cycles;
  longint window_cycles;

  // Run state
  longint cycle;
  bit     env_active;
  bit     monitor_on;
  bit     generating;
  int     generated[NumNodes];
  longint last_eject_cycle;
  bit     measuring;
  longint window_flits;
  longint anchor_request_cycles;

  // Sources and injectors
  packet_t source_queue[NumNodes][NumVcs][$];
  int      seq_next[NumNodes][NumVcs];
  int      inj_credit[NumNodes][NumVcs];
  bit      inj_busy[NumNodes][NumVcs];
  packet_t inj_packet[NumNodes][NumVcs];
  int      inj_index[NumNodes][NumVcs];
  logic [5:0] inj_history[NumNodes][NumVcs];
  int      inj_critical_last[NumNodes];
  int      inj_bulk_last[NumNodes];

  // Scoreboard
  packet_t expected[NumNodes][NumNodes][NumVcs][$];
  packet_t inflight[longint];
  longint  outstanding;
  longint  packets_sent;
  longint  packets_received;
  longint  flits_received;
  longint  latency_sum;
  longint  latency_max;

  // Ejectors
  int      ej_fill[NumNodes][NumVcs];
  bit      ej_open[NumNodes][NumVcs];
  packet_t ej_packet[NumNodes][NumVcs];
  int      ej_index[NumNodes][NumVcs];
  int      ej_rate[NumNodes];
  longint  ej_rate_until[NumNodes];
  longint  ej_stall_until[NumNodes];
  longint  ej_vc_stall_until[NumNodes][NumVcs];

  // Link monitors
  int           link_count[NumNodes][NumPorts][NumVcs];
  bit           sent_open[NumNodes][NumPorts][NumVcs];
  bit           recv_open[NumNodes][NumPorts][NumVcs];
  packet_t      recv_packet[NumNodes][NumPorts][NumVcs];
  int           recv_index[NumNodes][NumPorts][NumVcs];
  logic [5:0]   recv_history[NumNodes][NumPorts][NumVcs];
  gx_flit_ctl_t sent_history[NumNodes][NumPorts][3];

  // Zero-load results
  int zero_load_pairs;
  int zero_load_misses;
  int zero_load_min_per_router_x100;
  int zero_load_max_per_router_x100;

  // Failure reporting
  // Under Verilator the functions marked no_inline_task stay calls. Inlined into every
  // unrolled loop iteration they made the C++ too large to compile in minutes.
  function automatic void fail(string message);
    /*verilator no_inline_task*/
    $display("ERROR cycle %0d: %s", cycle, message);
    $fatal(1, "mesh test failed at cycle %0d", cycle);
  endfunction

  // Geometry and expected routes
  function automatic int node_x(int node);
    return node % MeshX;
  endfunction

  function automatic int node_y(int node);
    return node / MeshX;
  endfunction

  function automatic int route_port(int node, int dst);
    if (node_x(dst) > node_x(node)) return 1;
    if (node_x(dst) < node_x(node)) return 3;
    if (node_y(dst) > node_y(node)) return 0;
    if (node_y(dst) < node_y(node)) return 2;
    return Local;
  endfunction

  // Node beyond output port, or -1 on an outward edge port
  function automatic int next_node(int node, int port);
    int x;
    int y;
    x = node_x(node);
    y = node_y(node);
    case (port)
      0: y++;
      1: x++;
      2: y--;
      3: x--;
      default: return node;
    endcase
    if (x < 0 || x >= MeshX || y < 0 || y >= MeshY) return -1;
    return y * MeshX + x;
  endfunction

  function automatic int routers_on_path(int src, int dst);
    int dx;
    int dy;
    dx = node_x(dst) - node_x(src);
    dy = node_y(dst) - node_y(src);
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy) + 1;
  endfunction

  // Payload contents
  function automatic logic [31:0] mix(logic [31:0] value);
    value = value ^ (value >> 16);
    value = value * 32'h85eb_ca6b;
    value = value ^ (value >> 13);
    value = value * 32'hc2b2_ae35;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic payload_t pattern(int src, int vc, int seq, int index);
    logic [PayloadWidth+31:0] wide;
    logic [31:0] key;
    key = mix(32'(seq) ^ mix({8'(src), 8'(vc), 16'(index)}));
    wide = '0;
    for (int chunk = 0; chunk * 32 < PayloadWidth; chunk++) begin
      wide[chunk*32+:32] = mix(key + 32'(chunk) * 32'h9e37_79b9);
    end
    return wide[PayloadWidth-1:0];
  endfunction

  // Body flit: index, source, VC and sequence number in the low 64 bits
  function automatic payload_t body_payload(int src, int vc, int seq, int index);
    payload_t word;
    word = pattern(src, vc, seq, index);
    word[7:0] = 8'(index);
    word[15:8] = 8'(src);
    word[17:16] = 2'(vc);
    word[31:18] = 14'h2d5b;
    word[63:32] = 32'(seq);
    return word;
  endfunction

  function automatic longint packet_key(int src, int vc, int seq);
    return (longint'(src) << 40) | (longint'(vc) << 36) | longint'(32'(seq));
  endfunction

  function automatic gx_head_t head_of(payload_t word);
    return gx_head_t'(word[HeadWidth-1:0]);
  endfunction

  function automatic int head_src(gx_head_t head);
    return int'(head.src_y) * MeshX + int'(head.src_x);
  endfunction

  function automatic int head_dst(gx_head_t head);
    return int'(head.dst_y) * MeshX + int'(head.dst_x);
  endfunction

  // The port field sits in the lowest bits of the head
  function automatic bit same_head(payload_t seen, payload_t sent);
    return seen[PayloadWidth-1:$bits(gx_port_e)] == sent[PayloadWidth-1:$bits(gx_port_e)];
  endfunction

  function automatic string flit_text(gx_flit_ctl_t ctl, payload_t word);
    /*verilator no_inline_task*/
    gx_head_t head;
    head = head_of(word);
    if (ctl.head) begin
      return $sformatf("head vc %0d tail %0d src %0d dst %0d seq %0d port %0d", ctl.vc,
                       ctl.tail, head_src(head), head_dst(head), head.addr[31:0], head.port);
    end
    return $sformatf("body vc %0d tail %0d src %0d seq %0d index %0d", ctl.vc, ctl.tail,
                     word[15:8], word[63:32], word[7:0]);
  endfunction

  // Packet construction
  function automatic int random_length();
    int pick;
    pick = $urandom_range(99);
    if (pick < 20) return 1;
    if (pick < 40) return MaxPacketFlits;
    return $urandom_range(MaxPacketFlits - 1, 2);
  endfunction

  function automatic packet_t make_packet(int src, int dst, int vc, int len);
    packet_t packet;
    gx_head_t head;
    packet.src = src;
    packet.dst = dst;
    packet.vc = vc;
    packet.len = len;
    packet.seq = seq_next[src][vc];
    packet.inject_cycle = -1;
    seq_next[src][vc]++;

    head = '0;
    head.addr = {8'(src), 32'(packet.seq)};
    head.size = 3'($urandom());
    head.burst = 2'($urandom());
    head.cache = 4'($urandom());
    head.prot = 3'($urandom());
    head.qos = 4'($urandom());
    head.split_first = 1'($urandom());
    head.split_last = 1'($urandom());
    head.resp = 2'($urandom());
    head.timestamp = 16'(cycle);
    head.beats_m1 = 4'(len > 1 ? len - 2 : 0);
    head.tag = 6'(packet.seq);
    head.local_id = 4'($urandom());
    head.crit = gx_vc_is_crit(gx_vc_t'(vc));
    if (vc < 2) head.msg = len > 1 ? MsgWriteReq : MsgReadReq;
    else head.msg = len > 1 ? MsgReadResp : MsgWriteResp;
    head.src_x = gx_coord_t'(node_x(src));
    head.src_y = gx_coord_t'(node_y(src));
    head.dst_x = gx_coord_t'(node_x(dst));
    head.dst_y = gx_coord_t'(node_y(dst));
    head.port = gx_xy_route(head.src_x, head.src_y, head.dst_x, head.dst_y);

    packet.head = pattern(src, vc, packet.seq, 255);
    packet.head[HeadWidth-1:0] = head;
    return packet;
  endfunction

  function automatic int pick_destination(int src);
    int candidates[$];
    int neighbour;
    if (traffic == "neighbour") begin
      for (int port = 0; port < 4; port++) begin
        neighbour = next_node(src, port);
        if (neighbour >= 0) candidates.push_back(neighbour);
      end
      return candidates[$urandom_range(candidates.size() - 1)];
    end
    if (traffic == "hotspot" && $urandom_range(999) < hotspot_permille) return hotspot_node;
    return $urandom_range(NumNodes - 1);
  endfunction

  function automatic void enqueue(packet_t packet);
    source_queue[packet.src][packet.vc].push_back(packet);
  endfunction

  // Environment reset, also used after a reset in mid-traffic
  function automatic void clear_environment();
    inflight.delete();
    outstanding = 0;
    for (int node = 0; node < NumNodes; node++) begin
      inj_critical_last[node] = 2;
      inj_bulk_last[node] = 3;
      ej_rate[node] = 100;
      ej_rate_until[node] = 0;
      ej_stall_until[node] = 0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        source_queue[node][vc].delete();
        inj_credit[node][vc] = Depth;
        inj_busy[node][vc] = 0;
        inj_index[node][vc] = 0;
        inj_history[node][vc] = '0;
        ej_fill[node][vc] = 0;
        ej_open[node][vc] = 0;
        ej_index[node][vc] = 0;
        ej_vc_stall_until[node][vc] = 0;
        for (int dst = 0; dst < NumNodes; dst++) expected[node][dst][vc].delete();
      end
      for (int port = 0; port < NumPorts; port++) begin
        for (int vc = 0; vc < NumVcs; vc++) begin
          link_count[node][port][vc] = Depth;
          sent_open[node][port][vc] = 0;
          recv_open[node][port][vc] = 0;
          recv_index[node][port][vc] = 0;
          recv_history[node][port][vc] = '0;
        end
        for (int age = 0; age < 3; age++) sent_history[node][port][age] = '0;
      end
    end
    inj_ctl <= '0;
    inj_payload <= '0;
    ej_credit <= '0;
  endfunction

  // Packet contents and route on the downstream side of link (node, port)
  function automatic void check_received(int node, int port, gx_flit_ctl_t seen, payload_t word,
                                         int downstream);
    /*verilator no_inline_task*/
    gx_head_t head;
    packet_t packet;
    longint key;
    int vc;

    if (!seen.valid) return;
    vc = seen.vc;
    if (seen.head) begin
      head = head_of(word);
      if (head.src_x >= MeshX || head.src_y >= MeshY || head.dst_x >= MeshX
          || head.dst_y >= MeshY) begin
        fail($sformatf("node %0d port %0d: corrupt head %s", node, port, flit_text(seen, word)));
      end
      key = packet_key(head_src(head), vc, head.addr[31:0]);
      if (!inflight.exists(key)) begin
        fail($sformatf("node %0d port %0d: unknown or duplicated packet %s", node, port,
                       flit_text(seen, word)));
      end
      packet = inflight[key];
      if (!same_head(word, packet.head)) begin
        fail($sformatf("node %0d port %0d: head contents changed %s", node, port,
                       flit_text(seen, word)));
      end
      if (route_port(node, packet.dst) != port) begin
        fail($sformatf("node %0d: packet left on port %0d, XY route is port %0d: %s", node, port,
                       route_port(node, packet.dst), flit_text(seen, word)));
      end
      if (int'(head.port) != route_port(downstream, packet.dst)) begin
        fail($sformatf("node %0d port %0d: lookahead port %0d, expected %0d: %s", node, port,
                       head.port, route_port(downstream, packet.dst), flit_text(seen, word)));
      end
      if (seen.tail != (packet.len == 1)) begin
        fail($sformatf("node %0d port %0d: tail flag %0d on head of %0d-flit packet", node, port,
                       seen.tail, packet.len));
      end
      recv_open[node][port][vc] = !seen.tail;
      recv_packet[node][port][vc] = packet;
      recv_index[node][port][vc] = 1;
    end else begin
      if (!recv_open[node][port][vc]) begin
        fail($sformatf("node %0d port %0d: body flit with no open packet %s", node, port,
                       flit_text(seen, word)));
      end
      packet = recv_packet[node][port][vc];
      if (word != body_payload(packet.src, vc, packet.seq, recv_index[node][port][vc])) begin
        fail($sformatf("node %0d port %0d: expected src %0d seq %0d index %0d, seen %s", node,
                       port, packet.src, packet.seq, recv_index[node][port][vc],
                       flit_text(seen, word)));
      end
      if (seen.tail != (recv_index[node][port][vc] == packet.len - 1)) begin
        fail($sformatf("node %0d port %0d: tail flag %0d at index %0d of %0d-flit packet", node,
                       port, seen.tail, recv_index[node][port][vc], packet.len));
      end
      recv_index[node][port][vc]++;
      if (seen.tail) recv_open[node][port][vc] = 0;
    end
  endfunction

  // Link monitor for router output (node, port)
  function automatic void monitor_link(int node, int port);
    /*verilator no_inline_task*/
    gx_flit_ctl_t sent;
    gx_flit_ctl_t seen;
    gx_flit_ctl_t delayed;
    gx_link_rev_t reverse;
    payload_t word;
    int downstream;
    int delay;
    int vc;

    sent = dut.link_sent_ctl[node][port];
    seen = dut.link_ctl[node][port];
    word = dut.link_payload[node][port];
    reverse = dut.link_rev[node][port];
    downstream = next_node(node, port);
    delay = (port == Local) ? 0 : LinkStages;

    // Outward edge ports stay silent
    if (downstream < 0) begin
      if (sent.valid || seen.valid) begin
        fail($sformatf("flit on outward port %0d of node %0d: %s", port, node,
                       flit_text(seen.valid ? seen : sent, word)));
      end
      if (reverse.credit != '0 || reverse.anchor_req != '0) begin
        fail($sformatf("reverse wires active on outward port %0d of node %0d: %b", port, node,
                       reverse));
      end
      return;
    end

    // Anchor requests only while anchoring is enabled, never from the ejector
    if (reverse.anchor_req != '0) begin
      if (anchor_mode == 0) begin
        fail($sformatf("node %0d port %0d: anchor request %b with anchoring disabled", node, port,
                       reverse.anchor_req));
      end
      if (port == Local) begin
        fail($sformatf("node %0d: anchor request on the ejection link", node));
      end
      anchor_request_cycles++;
    end

    // Link stages delay the flit control by exactly LinkStages cycles
    delayed = (delay == 0) ? sent : sent_history[node][port][delay];
    if (seen.valid != delayed.valid || (seen.valid && seen != delayed)) begin
      fail($sformatf("node %0d port %0d: link_ctl %b differs from link_sent_ctl %0d cycles ago %b",
                     node, port, seen, delay, delayed));
    end
    sent_history[node][port][2] = sent_history[node][port][1];
    sent_history[node][port][1] = sent;

    // Ejection link mirrors the ports
    if (port == Local) begin
      if (seen.valid != ej_ctl[node].valid
          || (seen.valid && (seen != ej_ctl[node] || word != ej_payload[node]))) begin
        fail($sformatf("node %0d: local link monitor differs from ej_ctl/ej_payload", node));
      end
      if (reverse.credit != ej_credit[node]) begin
        fail($sformatf("node %0d: local link credit %b differs from ej_credit %b", node,
                       reverse.credit, ej_credit[node]));
      end
    end

    // Rebuilt credit counter and one packet per VC, from the sent side
    if (sent.valid) begin
      vc = sent.vc;
      if (sent.head) begin
        if (link_count[node][port][vc] != Depth) begin
          fail($sformatf("node %0d port %0d vc %0d: head sent with %0d of %0d credits", node,
                         port, vc, link_count[node][port][vc], Depth));
        end
        if (sent_open[node][port][vc]) begin
          fail($sformatf("node %0d port %0d vc %0d: head sent inside an open packet", node,
                         port, vc));
        end
        sent_open[node][port][vc] = !sent.tail;
      end else begin
        if (!sent_open[node][port][vc]) begin
          fail($sformatf("node %0d port %0d vc %0d: body flit sent with no open packet", node,
                         port, vc));
        end
        if (sent.tail) sent_open[node][port][vc] = 0;
      end
      link_count[node][port][vc]--;
      if (link_count[node][port][vc] < 0) begin
        fail($sformatf("node %0d port %0d vc %0d: flit sent without a credit", node, port, vc));
      end
    end
    for (int credit_vc = 0; credit_vc < NumVcs; credit_vc++) begin
      if (reverse.credit[credit_vc]) begin
        link_count[node][port][credit_vc]++;
        if (link_count[node][port][credit_vc] > Depth) begin
          fail($sformatf("node %0d port %0d vc %0d: credit counter above %0d", node, port,
                         credit_vc, Depth));
        end
      end
    end

    check_received(node, port, seen, word, downstream);

    // Anchor requests only while the packet on that link VC was still open
    for (int bulk = 0; bulk < NumBulkVcs; bulk++) begin
      vc = 2 * bulk + 1;
      recv_history[node][port][vc] = {recv_history[node][port][vc][4:0],
                                      recv_open[node][port][vc]};
      if (reverse.anchor_req[bulk] && !recv_history[node][port][vc][LinkStages+2]) begin
        fail($sformatf("node %0d port %0d: anchor request for vc %0d without a packet open on that link VC %0d cycles earlier",
                       node, port, vc, LinkStages + 2));
      end
    end
  endfunction

  // Ejector of node: arrival checks against the scoreboard
  function automatic void eject_arrival(int node);
    /*verilator no_inline_task*/
    gx_flit_ctl_t ctl;
    payload_t word;
    gx_head_t head;
    packet_t packet;
    int vc;
    int src;
    longint latency;
    int routers;
    int expected_latency;
    int per_router_x100;

    ctl = ej_ctl[node];
    if (!ctl.valid) return;
    word = ej_payload[node];
    vc = ctl.vc;
    last_eject_cycle = cycle;
    flits_received++;
    if (measuring) window_flits++;

    if (ej_fill[node][vc] >= Depth) begin
      fail($sformatf("node %0d vc %0d: ejection buffer overflow (%0d flits)", node, vc, Depth));
    end
    ej_fill[node][vc]++;

    if (ctl.head) begin
      if (ej_open[node][vc]) begin
        fail($sformatf("node %0d vc %0d: new head inside packet src %0d seq %0d: %s", node, vc,
                       ej_packet[node][vc].src, ej_packet[node][vc].seq, flit_text(ctl, word)));
      end
      head = head_of(word);
      if (head.port != PortLocal) begin
        fail($sformatf("node %0d: head ejected with port %0d: %s", node, head.port,
                       flit_text(ctl, word)));
      end
      if (head_dst(head) != node) begin
        fail($sformatf("node %0d: head for another node: %s", node, flit_text(ctl, word)));
      end
      src = head_src(head);
      if (head.src_x >= MeshX || head.src_y >= MeshY || expected[src][node][vc].size() == 0) begin
        fail($sformatf("node %0d: packet not expected (duplicate or corrupt): %s", node,
                       flit_text(ctl, word)));
      end
      packet = expected[src][node][vc][0];
      if (packet.seq != int'(head.addr[31:0])) begin
        fail($sformatf("node %0d vc %0d from %0d: expected seq %0d, seen %s", node, vc, src,
                       packet.seq, flit_text(ctl, word)));
      end
      if (!same_head(word, packet.head)) begin
        fail($sformatf("node %0d: head contents differ: %s", node, flit_text(ctl, word)));
      end
      if (ctl.tail != (packet.len == 1)) begin
        fail($sformatf("node %0d: tail flag %0d on head of %0d-flit packet", node, ctl.tail,
                       packet.len));
      end

      // Zero-load latency, head to head, in hundredths of a cycle per router
      if (traffic == "zero_load") begin
        latency = cycle - 1 - packet.inject_cycle;
        routers = routers_on_path(packet.src, node);
        expected_latency = 2 * routers + LinkStages * (routers - 1);
        per_router_x100 = int'(latency - LinkStages * (routers - 1)) * 100 / routers;
        zero_load_pairs++;
        if (per_router_x100 < zero_load_min_per_router_x100) begin
          zero_load_min_per_router_x100 = per_router_x100;
        end
        if (per_router_x100 > zero_load_max_per_router_x100) begin
          zero_load_max_per_router_x100 = per_router_x100;
        end
        if (latency != longint'(expected_latency)) begin
          zero_load_misses++;
          if (zero_load_misses <= 10) begin
            $display("ERROR zero-load: src %0d dst %0d vc %0d, %0d routers, head latency %0d, expected %0d",
                     packet.src, node, vc, routers, latency, expected_latency);
          end
        end
      end

      ej_open[node][vc] = 1;
      ej_packet[node][vc] = packet;
      ej_index[node][vc] = 0;
    end else begin
      if (!ej_open[node][vc]) begin
        fail($sformatf("node %0d vc %0d: body flit with no open packet: %s", node, vc,
                       flit_text(ctl, word)));
      end
      packet = ej_packet[node][vc];
      if (word != body_payload(packet.src, vc, packet.seq, ej_index[node][vc])) begin
        fail($sformatf("node %0d vc %0d: expected src %0d seq %0d index %0d, seen %s", node, vc,
                       packet.src, packet.seq, ej_index[node][vc], flit_text(ctl, word)));
      end
      if (ctl.tail != (ej_index[node][vc] == packet.len - 1)) begin
        fail($sformatf("node %0d vc %0d: tail flag %0d at index %0d of %0d-flit packet", node,
                       vc, ctl.tail, ej_index[node][vc], packet.len));
      end
    end

    // Packet complete
    ej_index[node][vc]++;
    if (ctl.tail) begin
      packet = ej_packet[node][vc];
      void'(expected[packet.src][node][vc].pop_front());
      inflight.delete(packet_key(packet.src, vc, packet.seq));
      ej_open[node][vc] = 0;
      outstanding--;
      packets_received++;
      latency = cycle - 1 - packet.inject_cycle;
      latency_sum += latency;
      if (latency > latency_max) latency_max = latency;
    end
  endfunction

  // Ejector of node: consumption with random backpressure
  function automatic void eject_consume(int node);
    /*verilator no_inline_task*/
    logic [NumVcs-1:0] credit;
    credit = '0;
    if (backpressure != 0) begin
      if (cycle >= ej_rate_until[node]) begin
        case ($urandom_range(3))
          0: ej_rate[node] = 100;
          1: ej_rate[node] = 70;
          2: ej_rate[node] = 40;
          default: ej_rate[node] = 15;
        endcase
        ej_rate_until[node] = cycle + $urandom_range(2000, 300);
      end
      if (cycle >= ej_stall_until[node] && $urandom_range(2999) == 0) begin
        ej_stall_until[node] = cycle + $urandom_range(400, 64);
      end
    end
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (backpressure != 0 && cycle >= ej_vc_stall_until[node][vc]
          && $urandom_range(1999) == 0) begin
        ej_vc_stall_until[node][vc] = cycle + $urandom_range(200, 20);
      end
      if (ej_fill[node][vc] == 0) continue;
      if (backpressure != 0) begin
        if (cycle < ej_stall_until[node] || cycle < ej_vc_stall_until[node][vc]) continue;
        if ($urandom_range(99) >= ej_rate[node]) continue;
      end
      credit[vc] = 1'b1;
      ej_fill[node][vc]--;
    end
    ej_credit[node] <= credit;
  endfunction

  // Injector of node: credits from the local input, then one flit
  function automatic void inject(int node);
    /*verilator no_inline_task*/
    gx_flit_ctl_t ctl;
    payload_t word;
    packet_t packet;
    logic [NumVcs-1:0] ready;
    int vc;

    for (int credit_vc = 0; credit_vc < NumVcs; credit_vc++) begin
      if (inj_rev[node].credit[credit_vc]) begin
        inj_credit[node][credit_vc]++;
        if (inj_credit[node][credit_vc] > Depth) begin
          fail($sformatf("node %0d vc %0d: local input returned more than %0d credits", node,
                         credit_vc, Depth));
        end
      end
    end

    if (anchor_mode == 0 && inj_rev[node].anchor_req != '0) begin
      fail($sformatf("node %0d: local input requests an anchor with anchoring disabled", node));
    end
    for (int bulk = 0; bulk < NumBulkVcs; bulk++) begin
      vc = 2 * bulk + 1;
      inj_history[node][vc] = {inj_history[node][vc][4:0], inj_busy[node][vc]};
      if (inj_rev[node].anchor_req[bulk] && !inj_history[node][vc][2]) begin
        fail($sformatf("node %0d: local input requests an anchor for vc %0d without a packet open there 2 cycles earlier",
                       node, vc));
      end
    end

    // Injection rule of the local link: critical flits by round robin, then the bulk packet
    // in progress (VC 3 first), then a new bulk head. A VC 1 head waits for any VC 3 packet,
    // and a VC 3 head waits for a VC 1 packet in progress unless that one has no credit.
    ctl = '0;
    word = '0;
    ready = '0;
    for (int candidate = 0; candidate < NumVcs; candidate++) begin
      if (inj_busy[node][candidate]) ready[candidate] = inj_credit[node][candidate] > 0;
      else ready[candidate] = source_queue[node][candidate].size() > 0
                              && inj_credit[node][candidate] == Depth;
    end
    if (inject_gap_permille > 0 && $urandom_range(999) < inject_gap_permille) ready = '0;
    vc = -1;
    if (ready[0] || ready[2]) begin
      vc = (ready[0] && ready[2]) ? 2 - inj_critical_last[node] : (ready[0] ? 0 : 2);
      inj_critical_last[node] = vc;
    end else if (inj_busy[node][3] && ready[3]) begin
      vc = 3;
    end else if (inj_busy[node][1] && ready[1]) begin
      vc = 1;
    end else begin
      bit start_request;
      bit start_response;
      start_request = !inj_busy[node][1] && ready[1] && !inj_busy[node][3];
      start_response = !inj_busy[node][3] && ready[3]
          && (!inj_busy[node][1] || inj_credit[node][1] == 0);
      if (start_request && start_response) vc = inj_bulk_last[node] == 1 ? 3 : 1;
      else if (start_request) vc = 1;
      else if (start_response) vc = 3;
      if (vc >= 0) inj_bulk_last[node] = vc;
    end
    if (vc >= 0) begin
      if (!inj_busy[node][vc]) begin
        packet = source_queue[node][vc].pop_front();
        packet.inject_cycle = cycle;
        inj_packet[node][vc] = packet;
        inj_busy[node][vc] = 1;
        inj_index[node][vc] = 0;
        expected[packet.src][packet.dst][vc].push_back(packet);
        inflight[packet_key(packet.src, vc, packet.seq)] = packet;
        outstanding++;
        packets_sent++;
      end
      packet = inj_packet[node][vc];
      ctl.valid = 1'b1;
      ctl.vc = gx_vc_t'(vc);
      ctl.head = inj_index[node][vc] == 0;
      ctl.tail = inj_index[node][vc] == packet.len - 1;
      word = ctl.head ? packet.head : body_payload(packet.src, vc, packet.seq,
                                                   inj_index[node][vc]);
      inj_credit[node][vc]--;
      inj_index[node][vc]++;
      if (ctl.tail) inj_busy[node][vc] = 0;
    end
    inj_ctl[node] <= ctl;
    inj_payload[node] <= word;
  endfunction

  // Traffic sources
  function automatic void generate_random();
    if (!generating) return;
    for (int node = 0; node < NumNodes; node++) begin
      if (generated[node] >= packets_per_node) continue;
      // One packet of 9 flits on average carries load_permille/1000 flits a cycle
      if ($urandom_range(8999) < load_permille) begin
        enqueue(make_packet(node, pick_destination(node), $urandom_range(NumVcs - 1),
                            random_length()));
        generated[node]++;
      end
    end
  endfunction

  // Destinations exclude the source, so every packet crosses at least one link. With bulk_only
  // set, packets take VC 1 or 3 as the network interfaces send bulk requests and responses.
  function automatic void generate_saturation();
    int dst;
    int vc;
    if (!generating) return;
    for (int node = 0; node < NumNodes; node++) begin
      if ($urandom_range(MaxPacketFlits * 1000 - 1) < load_permille) begin
        dst = (node + 1 + $urandom_range(NumNodes - 2)) % NumNodes;
        vc = $urandom_range(NumVcs - 1);
        if (bulk_only != 0) vc = vc | 1;
        enqueue(make_packet(node, dst, vc, MaxPacketFlits));
      end
    end
  endfunction

  function automatic bit network_idle();
    if (outstanding != 0) return 0;
    for (int node = 0; node < NumNodes; node++) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (source_queue[node][vc].size() != 0 || inj_busy[node][vc]) return 0;
        if (ej_fill[node][vc] != 0 || inj_credit[node][vc] != Depth) return 0;
        for (int port = 0; port < NumPorts; port++) begin
          if (link_count[node][port][vc] != Depth) return 0;
        end
      end
    end
    return 1;
  endfunction

  // One clock cycle of the environment, run at the rising edge
  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > max_cycles) fail($sformatf("cycle watchdog: %0d cycles", max_cycles));
    if (anchor_mode == 2 && cycle % 256 == 0) begin
      for (int node = 0; node < NumNodes; node++) anchor_en[node] <= NumPorts'($urandom());
    end
    if (!env_active) return;

    if (monitor_on) begin
      for (int node = 0; node < NumNodes; node++) begin
        for (int port = 0; port < NumPorts; port++) monitor_link(node, port);
        eject_arrival(node);
      end
      if (outstanding != 0 && cycle - last_eject_cycle > stall_limit) begin
        fail($sformatf("no flit ejected for %0d cycles with %0d packets outstanding",
                       stall_limit, outstanding));
      end
    end
    for (int node = 0; node < NumNodes; node++) begin
      eject_consume(node);
      inject(node);
    end
  endtask

  // Reset: hold, then release with a packet on every local input in the first cycle
  task automatic apply_reset(int hold_cycles);
    env_active = 0;
    monitor_on = 0;
    #(ClockHalf / 2);
    rst_n = 1'b0;
    clear_environment();
    repeat (hold_cycles) step();
    for (int node = 0; node < NumNodes; node++) begin
      if (traffic != "zero_load") begin
        enqueue(make_packet(node, pick_destination(node), $urandom_range(NumVcs - 1),
                            random_length()));
      end
    end
    env_active = 1;
    step();
    @(negedge clk);
    rst_n = 1'b1;
    monitor_on = 1;
    last_eject_cycle = cycle;
  endtask

  task automatic drain(string phase);
    longint start;
    start = cycle;
    generating = 0;
    while (!network_idle()) begin
      step();
      if (cycle - start > drain_limit) begin
        for (int node = 0; node < NumNodes; node++) begin
          for (int vc = 0; vc < NumVcs; vc++) begin
            $display("node %0d vc %0d: queued %0d busy %0d credits %0d ejector fill %0d", node,
                     vc, source_queue[node][vc].size(), inj_busy[node][vc],
                     inj_credit[node][vc], ej_fill[node][vc]);
          end
        end
        fail($sformatf("%s: drain timeout after %0d cycles, %0d packets outstanding", phase,
                       drain_limit, outstanding));
      end
    end
    repeat (2 * LinkStages + 8) step();
    check_idle(phase);
  endtask

  function automatic void check_idle(string phase);
    gx_link_rev_t reverse;
    if (!network_idle()) fail($sformatf("%s: network not idle at the end", phase));
    if (inflight.size() != 0) fail($sformatf("%s: %0d packets in flight", phase, inflight.size()));
    for (int node = 0; node < NumNodes; node++) begin
      if (inj_rev[node].anchor_req != '0) begin
        fail($sformatf("%s: node %0d local input still requests an anchor", phase, node));
      end
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (ej_open[node][vc]) fail($sformatf("%s: node %0d vc %0d packet open", phase, node, vc));
        for (int src = 0; src < NumNodes; src++) begin
          if (expected[src][node][vc].size() != 0) begin
            fail($sformatf("%s: %0d packets from %0d to %0d on vc %0d lost", phase,
                           expected[src][node][vc].size(), src, node, vc));
          end
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        reverse = dut.link_rev[node][port];
        if (reverse.anchor_req != '0) begin
          fail($sformatf("%s: node %0d port %0d anchor request still raised", phase, node, port));
        end
        for (int vc = 0; vc < NumVcs; vc++) begin
          if (sent_open[node][port][vc] || recv_open[node][port][vc]) begin
            fail($sformatf("%s: node %0d port %0d vc %0d not idle", phase, node, port, vc));
          end
          if (link_count[node][port][vc] != Depth) begin
            fail($sformatf("%s: node %0d port %0d vc %0d has %0d of %0d credits", phase, node,
                           port, vc, link_count[node][port][vc], Depth));
          end
        end
      end
    end
    $display("%s: idle, every credit counter full", phase);
  endfunction

  function automatic int raised_anchor_requests();
    gx_link_rev_t reverse;
    int count;
    count = 0;
    for (int node = 0; node < NumNodes; node++) begin
      for (int port = 0; port < NumPorts; port++) begin
        reverse = dut.link_rev[node][port];
        count += $countones(reverse.anchor_req);
      end
    end
    return count;
  endfunction

  // Traffic phases
  task automatic run_random(string phase, longint reset_at);
    for (int node = 0; node < NumNodes; node++) generated[node] = 0;
    generating = 1;
    while (generating) begin
      generate_random();
      step();
      // With anchoring on, wait for a held anchor so that the reset meets one
      if (reset_at > 0 && cycle >= reset_at
          && (anchor_mode == 0 || raised_anchor_requests() > 0 || cycle >= reset_at + 2000)) begin
        $display("%s: reset asserted at cycle %0d with %0d packets outstanding, %0d anchor requests raised",
                 phase, cycle, outstanding, raised_anchor_requests());
        return;
      end
      generating = 0;
      for (int node = 0; node < NumNodes; node++) begin
        if (generated[node] < packets_per_node) generating = 1;
      end
    end
    drain(phase);
  endtask

  task automatic run_zero_load();
    int vc;
    int len;
    zero_load_min_per_router_x100 = 1 << 30;
    zero_load_max_per_router_x100 = 0;
    for (int src = 0; src < NumNodes; src++) begin
      for (int dst = 0; dst < NumNodes; dst++) begin
        for (int pass = 0; pass < zero_load_vcs; pass++) begin
          vc = (src + dst + pass) % NumVcs;
          len = random_length();
          enqueue(make_packet(src, dst, vc, len));
          step();
          while (!network_idle()) step();
          repeat (2) step();
        end
      end
    end
    check_idle("zero-load");
  endtask

  task automatic run_saturation();
    longint window_start;
    generating = 1;
    repeat (warmup_cycles) begin
      generate_saturation();
      step();
    end
    window_start = cycle;
    window_flits = 0;
    measuring = 1;
    repeat (window_cycles) begin
      generate_saturation();
      step();
    end
    measuring = 0;

    // Packets still in the source queues never entered the mesh and are dropped
    for (int node = 0; node < NumNodes; node++) begin
      for (int vc = 0; vc < NumVcs; vc++) source_queue[node][vc].delete();
    end
    $display("saturation: %0d flits ejected in %0d cycles from cycle %0d", window_flits,
             window_cycles, window_start);
    drain("saturation");
  endtask

  // Main
  initial begin
    real throughput;
    longint reset_at;

    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    env_active = 0;
    monitor_on = 0;
    generating = 0;
    measuring = 0;
    window_flits = 0;
    anchor_request_cycles = 0;
    packets_sent = 0;
    packets_received = 0;
    flits_received = 0;
    latency_sum = 0;
    latency_max = 0;
    last_eject_cycle = 0;
    zero_load_pairs = 0;
    zero_load_misses = 0;
    for (int node = 0; node < NumNodes; node++) begin
      generated[node] = 0;
      for (int vc = 0; vc < NumVcs; vc++) seq_next[node][vc] = 0;
    end
    inj_ctl = '0;
    inj_payload = '0;
    ej_credit = '0;

    if (!$value$plusargs("traffic=%s", traffic)) traffic = "uniform";
    if (!$value$plusargs("target=%s", target_name)) target_name = "(direct run)";
    if (!$value$plusargs("anchor=%d", anchor_mode)) anchor_mode = 0;
    if (!$value$plusargs("packets=%d", packets_per_node)) packets_per_node = 200;
    if (!$value$plusargs("load=%d", load_permille)) load_permille = 300;
    if (!$value$plusargs("hotspot=%d", hotspot_permille)) hotspot_permille = 700;
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 1;
    if (!$value$plusargs("inject_gap=%d", inject_gap_permille)) inject_gap_permille = 50;
    if (!$value$plusargs("reset_in_traffic=%d", reset_in_traffic)) reset_in_traffic = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("drain_limit=%d", drain_limit)) drain_limit = 40000;
    if (!$value$plusargs("stall_limit=%d", stall_limit)) stall_limit = 5000;
    if (!$value$plusargs("zero_load_vcs=%d", zero_load_vcs)) zero_load_vcs = 1;
    if (!$value$plusargs("bulk_only=%d", bulk_only)) bulk_only = 0;
    if (!$value$plusargs("warmup=%d", warmup_cycles)) warmup_cycles = 1000;
    if (!$value$plusargs("window=%d", window_cycles)) window_cycles = 3000;
    hotspot_node = $urandom_range(NumNodes - 1);

    anchor_en = anchor_mode != 0 ? '1 : '0;
    anchor_timeout = AnchorTimeoutWidth'(16);

    if (traffic == "zero_load" || traffic == "saturation") begin
      backpressure = 0;
      inject_gap_permille = 0;
    end
    if (traffic == "saturation" && !$value$plusargs("load=%d", load_permille)) begin
      load_permille = 1000;
    end

    $display("mesh test %s: %s build, %0dx%0d, link stages %0d, VC depth %0d, traffic %s, anchor %0d",
             target_name, BuildName, MeshX, MeshY, LinkStages, Depth, traffic, anchor_mode);
    if (traffic == "hotspot") $display("hotspot node %0d", hotspot_node);

    apply_reset(5);

    case (traffic)
      "zero_load": run_zero_load();
      "saturation": run_saturation();
      "uniform", "hotspot", "neighbour": begin
        if (reset_in_traffic != 0) begin
          reset_at = cycle + $urandom_range(1200, 600);
          run_random("before reset", reset_at);
          apply_reset($urandom_range(8, 2));
        end
        run_random(traffic, 0);
      end
      default: fail($sformatf("unknown traffic pattern '%s'", traffic));
    endcase

    $display("packets %0d sent, %0d received, %0d flits, mean latency %0d, max latency %0d cycles",
             packets_sent, packets_received, flits_received,
             packets_received != 0 ? latency_sum / packets_received : 0, latency_max);

    if (anchor_mode != 0) begin
      $display("anchor requests seen on %0d link cycles", anchor_request_cycles);
      if (anchor_request_cycles == 0) fail("anchoring enabled but no anchor request was raised");
    end

    if (traffic == "zero_load") begin
      if (zero_load_pairs == 0) fail("zero-load: no packet measured");
      $display("%s: zero-load latency over %0d packets, %0d.%02d to %0d.%02d cycles per router (requirement 2), link stages excluded",
               target_name, zero_load_pairs, zero_load_min_per_router_x100 / 100,
               zero_load_min_per_router_x100 % 100, zero_load_max_per_router_x100 / 100,
               zero_load_max_per_router_x100 % 100);
      if (zero_load_misses != 0) begin
        fail($sformatf("zero-load: %0d packets off 2 cycles per router", zero_load_misses));
      end
    end
    if (traffic == "saturation") begin
      throughput = real'(window_flits) / real'(NumNodes * window_cycles);
      $display("%s: saturation throughput %0.3f flits per node per cycle at offered load %0.2f (requirement 0.40)",
               target_name, throughput, real'(load_permille) / 1000.0);
      if (throughput < 0.40) fail($sformatf("saturation throughput %0.3f below 0.40", throughput));
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule

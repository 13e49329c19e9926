// Where late packets lost their cycles, rebuilt from the links of the mesh
package gx_link_attrib_pkg;
  import gx_pkg::*;

  typedef enum int {
    LostAnchor,
    LostRoundRobin,
    LostCritical,
    LostNoCredit,
    LostUpstream,
    LostInputPort,
    LostInjectOther,
    LostInjectCredit,
    LostInjectIdle,
    NumReasons
  } gx_lost_e;

  typedef enum int {
    KindInject,
    KindRouter,
    KindEject,
    NumKinds
  } gx_link_kind_e;

  // Injection link, up to 2 x 3 router links between routers, and the ejection link
  localparam int MaxLinks = 9;

  function automatic string reason_name(int reason);
    case (reason)
      LostAnchor: return "anchor of another packet";
      LostRoundRobin: return "round robin to the other bulk VC";
      LostCritical: return "critical flit";
      LostNoCredit: return "no credit";
      LostUpstream: return "upstream empty";
      LostInputPort: return "input port sent another VC";
      LostInjectOther: return "injection, other bulk packet";
      LostInjectCredit: return "injection, no credit";
      default: return "injection, no flit offered";
    endcase
  endfunction

  // One packet from head injection to tail ejection
  typedef struct {
    longint id;
    longint address;
    int     src;
    int     dst;
    int     vc;
    int     len;
    int     links;
    longint inject_cycle;
    longint eject_head;
    longint eject_tail;
    longint head_at[MaxLinks];
    longint tail_at[MaxLinks];
    int     node_at[MaxLinks];
    int     port_at[MaxLinks];
    int     lost[MaxLinks][NumReasons];
    int     span_lost[MaxLinks][NumReasons];
  } gx_attrib_packet_t;

  // The testbench fills the link inputs of a cycle and calls step(). A cycle lost by a packet
  // on a link is a cycle between its head and its tail on that link that carried no flit of
  // it. The reason is read from the state the allocator saw in the cycle before, which the
  // class rebuilds from flits, credits and the anchored VCs of every output.
  class gx_link_attrib #(
    int PayloadWidth = 288
  );
    typedef logic [PayloadWidth-1:0] payload_t;

    typedef struct {
      longint id;
      bit     head;
      bit     tail;
    } flit_t;

    typedef struct {
      int    node;
      int    port;
      int    vc;
      flit_t flit;
    } arrival_t;

    int mesh_x;
    int mesh_y;
    int depth;
    string errors[$];

    // Inputs of one cycle, [node] and [node][port]
    gx_flit_ctl_t        inj_ctl[];
    payload_t            inj_payload[];
    logic [NumVcs-1:0]   inj_credit_in[];
    gx_flit_ctl_t        out_ctl[][NumPorts];
    // Packed by port, because Verilator 5.052 stops with an internal error on a
    // wide word read from an unpacked array inside a dynamic one
    payload_t [NumPorts-1:0] out_payload[];
    logic [NumVcs-1:0]   out_credit_in[][NumPorts];
    logic [NumVcs-1:0]   anchored[][NumPorts];

    // Rebuilt state
    gx_attrib_packet_t packets[longint];
    longint            next_id;
    flit_t             buffer[][NumPorts][NumVcs][$];
    int                out_credit[][NumPorts][NumVcs];
    longint            out_open[][NumPorts][NumVcs];
    int                out_source[][NumPorts][NumVcs];
    int                out_link[][NumPorts][NumVcs];
    int                inj_credit[][NumVcs];
    longint            inj_open[][NumVcs];
    logic [NumVcs-1:0] anchored_before[][NumPorts];
    logic [NumVcs-1:0] credit_before[][NumPorts];
    arrival_t          arriving[$];
    longint            cycle;

    // Packets whose tail was ejected in the last step
    gx_attrib_packet_t finished[$];

    // Totals over the packets passed to account()
    longint counted;
    longint late;
    longint late_extra;
    longint late_lost[NumKinds][NumReasons];
    longint all_lost[NumKinds][NumReasons];
    longint late_span_lost[NumKinds][NumReasons];

    function new(int mesh_x, int mesh_y, int depth);
      int nodes;
      this.mesh_x = mesh_x;
      this.mesh_y = mesh_y;
      this.depth = depth;
      nodes = mesh_x * mesh_y;
      inj_ctl = new[nodes];
      inj_payload = new[nodes];
      inj_credit_in = new[nodes];
      out_ctl = new[nodes];
      out_payload = new[nodes];
      out_credit_in = new[nodes];
      anchored = new[nodes];
      buffer = new[nodes];
      out_credit = new[nodes];
      out_open = new[nodes];
      out_source = new[nodes];
      out_link = new[nodes];
      inj_credit = new[nodes];
      inj_open = new[nodes];
      anchored_before = new[nodes];
      credit_before = new[nodes];
      clear_totals();
      reset();
    endfunction

    function void clear_totals();
      counted = 0;
      late = 0;
      late_extra = 0;
      foreach (late_lost[kind, reason]) begin
        late_lost[kind][reason] = 0;
        all_lost[kind][reason] = 0;
        late_span_lost[kind][reason] = 0;
      end
    endfunction

    // Mesh reset: every buffer empty and every credit back
    function void reset();
      packets.delete();
      arriving.delete();
      finished.delete();
      next_id = 1;
      cycle = 0;
      for (int node = 0; node < mesh_x * mesh_y; node++) begin
        inj_ctl[node] = '0;
        inj_credit_in[node] = '0;
        for (int port = 0; port < NumPorts; port++) begin
          out_ctl[node][port] = '0;
          out_credit_in[node][port] = '0;
          anchored[node][port] = '0;
          anchored_before[node][port] = '0;
          credit_before[node][port] = '0;
          for (int vc = 0; vc < NumVcs; vc++) begin
            buffer[node][port][vc].delete();
            out_credit[node][port][vc] = depth;
            out_open[node][port][vc] = -1;
            out_source[node][port][vc] = -1;
            out_link[node][port][vc] = -1;
          end
        end
        for (int vc = 0; vc < NumVcs; vc++) begin
          inj_credit[node][vc] = depth;
          inj_open[node][vc] = -1;
        end
      end
    endfunction

    function void error(string message);
      errors.push_back($sformatf("link attribution, cycle %0d: %s", cycle, message));
    endfunction

    // Identity of a head on its way, the lookahead port being rewritten at every hop
    function payload_t head_key(payload_t word);
      gx_head_t head;
      head = gx_head_t'(word[HeadWidth-1:0]);
      head.port = PortNorth;
      word[HeadWidth-1:0] = head;
      return word;
    endfunction

    payload_t key_of[longint];

    function int beyond(int node, int port);
      case (port)
        PortNorth: return node + mesh_x;
        PortEast: return node + 1;
        PortSouth: return node - mesh_x;
        default: return node - 1;
      endcase
    endfunction

    function int opposite(int port);
      return (port + 2) % 4;
    endfunction

    // Why packet `id` sent no flit on router output (node, port) in the grant cycle
    function int router_reason(int node, int port, int vc, int source);
      gx_flit_ctl_t sent;
      sent = out_ctl[node][port];
      if (buffer[node][source][vc].size() == 0) return LostUpstream;
      if (out_credit[node][port][vc] == 0) return LostNoCredit;
      if (sent.valid && gx_vc_is_crit(sent.vc)) return LostCritical;
      if (sent.valid && anchored_before[node][port][sent.vc]) return LostAnchor;
      if (sent.valid) return LostRoundRobin;
      return LostInputPort;
    endfunction

    function int inject_reason(int node, int vc);
      gx_flit_ctl_t sent;
      sent = inj_ctl[node];
      if (inj_credit[node][vc] == 0) return LostInjectCredit;
      if (sent.valid && gx_vc_is_crit(sent.vc)) return LostCritical;
      if (sent.valid) return LostInjectOther;
      return LostInjectIdle;
    endfunction

    function void lose(longint id, int link, int reason);
      if (link >= MaxLinks) begin
        error($sformatf("packet %0d on link %0d of a path longer than %0d", id, link, MaxLinks));
        return;
      end
      packets[id].lost[link][reason]++;

      // Only cycles after the head left the mesh stretch the head-to-tail span
      if (packets[id].eject_head != 0) packets[id].span_lost[link][reason]++;
    endfunction

    // One cycle of observed links
    function void step();
      arrival_t now[$];
      gx_flit_ctl_t ctl;
      flit_t flit;
      gx_head_t head;
      longint id;
      int source;
      int link;
      int vc;

      cycle++;

      // Cycles lost on router outputs, and on injection links
      for (int node = 0; node < mesh_x * mesh_y; node++) begin
        for (int port = 0; port < NumPorts; port++) begin
          for (vc = 0; vc < NumVcs; vc++) begin
            id = out_open[node][port][vc];
            if (id < 0) continue;
            ctl = out_ctl[node][port];
            if (ctl.valid && int'(ctl.vc) == vc) continue;
            lose(id, out_link[node][port][vc], router_reason(node, port, vc, out_source[node][port][vc]));
          end
        end
        for (vc = 0; vc < NumVcs; vc++) begin
          id = inj_open[node][vc];
          if (id < 0) continue;
          ctl = inj_ctl[node];
          if (ctl.valid && int'(ctl.vc) == vc) continue;
          lose(id, 0, inject_reason(node, vc));
        end
      end

      // Flits leaving router outputs
      for (int node = 0; node < mesh_x * mesh_y; node++) begin
        for (int port = 0; port < NumPorts; port++) begin
          ctl = out_ctl[node][port];
          if (!ctl.valid) continue;
          vc = int'(ctl.vc);
          if (ctl.head) begin
            source = -1;
            for (int in_port = 0; in_port < NumPorts && source < 0; in_port++) begin
              if (buffer[node][in_port][vc].size() == 0) continue;
              flit = buffer[node][in_port][vc][0];
              if (flit.head && key_of[flit.id] == head_key(out_payload[node][port])) begin
                source = in_port;
              end
            end
            if (source < 0) begin
              error($sformatf("node %0d port %0d vc %0d: head from no input buffer", node, port, vc));
              continue;
            end
            id = buffer[node][source][vc][0].id;
            link = packets[id].links;
            packets[id].links++;
            if (link < MaxLinks) begin
              packets[id].head_at[link] = cycle;
              packets[id].node_at[link] = node;
              packets[id].port_at[link] = port;
            end
            out_open[node][port][vc] = id;
            out_source[node][port][vc] = source;
            out_link[node][port][vc] = link;
          end
          id = out_open[node][port][vc];
          source = out_source[node][port][vc];
          if (id < 0 || buffer[node][source][vc].size() == 0
              || buffer[node][source][vc][0].id != id) begin
            error($sformatf("node %0d port %0d vc %0d: flit of no packet in progress", node, port, vc));
            continue;
          end
          flit = buffer[node][source][vc].pop_front();
          if (flit.head != ctl.head || flit.tail != ctl.tail) begin
            error($sformatf("node %0d port %0d vc %0d: head or tail flag out of place", node, port, vc));
          end
          out_credit[node][port][vc]--;
          if (out_credit[node][port][vc] < 0) error($sformatf("node %0d port %0d vc %0d: no credit", node, port, vc));
          if (ctl.tail) begin
            link = out_link[node][port][vc];
            if (link < MaxLinks) packets[id].tail_at[link] = cycle;
            out_open[node][port][vc] = -1;
            out_source[node][port][vc] = -1;
            out_link[node][port][vc] = -1;
          end
          if (port == PortLocal) begin
            if (ctl.head) packets[id].eject_head = cycle;
            packets[id].len++;
            if (ctl.tail) begin
              packets[id].eject_tail = cycle;
              finished.push_back(packets[id]);
              packets.delete(id);
              key_of.delete(id);
            end
          end else begin
            now.push_back('{node: beyond(node, port), port: opposite(port), vc: vc, flit: flit});
          end
        end
      end

      // Flits entering the local inputs
      for (int node = 0; node < mesh_x * mesh_y; node++) begin
        ctl = inj_ctl[node];
        if (!ctl.valid) continue;
        vc = int'(ctl.vc);
        if (ctl.head) begin
          gx_attrib_packet_t packet;
          head = gx_head_t'(inj_payload[node][HeadWidth-1:0]);
          packet = '{default: 0};
          packet.id = next_id++;
          packet.address = longint'(head.addr);
          packet.src = node;
          packet.dst = int'(head.dst_y) * mesh_x + int'(head.dst_x);
          packet.vc = vc;
          packet.links = 1;
          packet.inject_cycle = cycle;
          packet.head_at[0] = cycle;
          packet.node_at[0] = node;
          packet.port_at[0] = -1;
          packets[packet.id] = packet;
          key_of[packet.id] = head_key(inj_payload[node]);
          inj_open[node][vc] = packet.id;
        end
        id = inj_open[node][vc];
        if (id < 0) begin
          error($sformatf("node %0d vc %0d: injected body outside a packet", node, vc));
          continue;
        end
        inj_credit[node][vc]--;
        if (inj_credit[node][vc] < 0) error($sformatf("node %0d vc %0d: injected without a credit", node, vc));
        now.push_back('{node: node, port: PortLocal, vc: vc,
                        flit: '{id: id, head: ctl.head, tail: ctl.tail}});
        if (ctl.tail) begin
          packets[id].tail_at[0] = cycle;
          inj_open[node][vc] = -1;
        end
      end

      // Flits of the last cycle reach the front of their buffers now, this cycle's next
      foreach (arriving[index]) begin
        buffer[arriving[index].node][arriving[index].port][arriving[index].vc].push_back(
            arriving[index].flit);
      end
      arriving = now;

      // A credit pulse counts one cycle later at a router, at once at an injector
      for (int node = 0; node < mesh_x * mesh_y; node++) begin
        for (int port = 0; port < NumPorts; port++) begin
          for (vc = 0; vc < NumVcs; vc++) out_credit[node][port][vc] += int'(credit_before[node][port][vc]);
          credit_before[node][port] = out_credit_in[node][port];
          anchored_before[node][port] = anchored[node][port];
        end
        for (vc = 0; vc < NumVcs; vc++) inj_credit[node][vc] += int'(inj_credit_in[node][vc]);
      end
    endfunction

    function int link_kind(gx_attrib_packet_t packet, int link);
      if (link == 0) return KindInject;
      if (link == packet.links - 1) return KindEject;
      return KindRouter;
    endfunction

    // Counts a measured packet into the totals
    function void account(gx_attrib_packet_t packet, int limit);
      bit is_late;
      counted++;
      is_late = packet.eject_tail - packet.eject_head > limit;
      if (is_late) begin
        late++;
        late_extra += packet.eject_tail - packet.eject_head - (packet.len - 1);
      end
      for (int link = 0; link < packet.links && link < MaxLinks; link++) begin
        for (int reason = 0; reason < NumReasons; reason++) begin
          all_lost[link_kind(packet, link)][reason] += packet.lost[link][reason];
          if (is_late) late_lost[link_kind(packet, link)][reason] += packet.lost[link][reason];
          if (is_late) late_span_lost[link_kind(packet, link)][reason] += packet.span_lost[link][reason];
        end
      end
    endfunction

    // Head-to-tail span and lost cycles on each link of one packet
    function string describe(gx_attrib_packet_t packet);
      string text;
      text = $sformatf("from %0d to %0d vc %0d, ejected head to tail %0d:", packet.src, packet.dst,
                       packet.vc, packet.eject_tail - packet.eject_head);
      for (int link = 0; link < packet.links && link < MaxLinks; link++) begin
        string lost;
        lost = "";
        for (int reason = 0; reason < NumReasons; reason++) begin
          if (packet.lost[link][reason] != 0) begin
            lost = {lost, $sformatf(" %0d %s,", packet.lost[link][reason], reason_name(reason))};
          end
        end
        if (link == 0) text = {text, $sformatf(" [inject at %0d", packet.node_at[link])};
        else text = {text, $sformatf(" [node %0d port %0d", packet.node_at[link], packet.port_at[link])};
        text = {text, $sformatf(" span %0d%s]", packet.tail_at[link] - packet.head_at[link], lost)};
      end
      return text;
    endfunction

    // The table of lost cycles, late packets and all measured packets
    function void report(string name);
      longint late_total[NumKinds];
      longint all_total;
      $display("%s: lost cycles of the %0d late packets of %0d measured (%0d cycles over %0d flits in all), per link and reason:",
               name, late, counted, late_extra, MaxPacketFlits);
      $display("%s:   %-34s %10s %10s %10s %10s %12s", name, "reason", "injection", "routers",
               "ejection", "late, all", "every packet");
      foreach (late_total[kind]) late_total[kind] = 0;
      for (int reason = 0; reason < NumReasons; reason++) begin
        longint late_sum;
        longint all_sum;
        late_sum = 0;
        all_sum = 0;
        for (int kind = 0; kind < NumKinds; kind++) begin
          late_sum += late_lost[kind][reason];
          all_sum += all_lost[kind][reason];
          late_total[kind] += late_lost[kind][reason];
        end
        $display("%s:   %-34s %10d %10d %10d %10d %12d", name, reason_name(reason),
                 late_lost[KindInject][reason], late_lost[KindRouter][reason],
                 late_lost[KindEject][reason], late_sum, all_sum);
      end
      all_total = 0;
      foreach (all_lost[kind, reason]) all_total += all_lost[kind][reason];
      $display("%s:   %-34s %10d %10d %10d %10d %12d", name, "total", late_total[KindInject],
               late_total[KindRouter], late_total[KindEject],
               late_total[KindInject] + late_total[KindRouter] + late_total[KindEject], all_total);
    endfunction

    function string padded(string text, int width);
      string result;
      result = text;
      while (result.len() < width) result = {result, " "};
      return result;
    endfunction

    // The same for late packets, counting only the cycles after the head was ejected
    function void report_span(string name);
      longint kind_total[NumKinds];
      $display("%s: lost cycles of the late packets after their head was ejected, per link and reason:", name);
      $display("%s:   %s %10s %10s %10s %10s", name, padded("reason", 34), "injection", "routers",
               "ejection", "all");
      foreach (kind_total[kind]) kind_total[kind] = 0;
      for (int reason = 0; reason < NumReasons; reason++) begin
        longint sum;
        sum = 0;
        for (int kind = 0; kind < NumKinds; kind++) begin
          sum += late_span_lost[kind][reason];
          kind_total[kind] += late_span_lost[kind][reason];
        end
        $display("%s:   %s %10d %10d %10d %10d", name, padded(reason_name(reason), 34),
                 late_span_lost[KindInject][reason], late_span_lost[KindRouter][reason],
                 late_span_lost[KindEject][reason], sum);
      end
      $display("%s:   %s %10d %10d %10d %10d", name, padded("total", 34), kind_total[KindInject],
               kind_total[KindRouter], kind_total[KindEject],
               kind_total[KindInject] + kind_total[KindRouter] + kind_total[KindEject]);
    endfunction

  endclass

endpackage

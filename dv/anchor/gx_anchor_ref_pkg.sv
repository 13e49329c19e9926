// Cycle reference of one router's allocation, link scheduling and anchoring
package gx_anchor_ref_pkg;
  import gx_pkg::*;

  localparam int Local = 4;
  localparam int NoVc = -1;

  // First eligible index after last, wrapping around
  function automatic int round_robin(int last, int count, logic [7:0] eligible);
    int index;
    for (int offset = 1; offset <= count; offset++) begin
      index = (last + offset) % count;
      if (eligible[index]) return index;
    end
    return -1;
  endfunction

  function automatic int bulk_index(int vc);
    return vc >> 1;
  endfunction

  // XY output port at node `here` towards `dst` on a mesh `width` nodes wide
  function automatic int xy_port(int width, int here, int dst);
    gx_port_e port;
    port = gx_xy_route(gx_coord_t'(here % width), gx_coord_t'(here / width),
                       gx_coord_t'(dst % width), gx_coord_t'(dst / width));
    return int'(port);
  endfunction

  // Node beyond output port `port`, or -1 off the edge
  function automatic int beyond(int width, int height, int here, int port);
    int x;
    int y;
    x = here % width;
    y = here / width;
    case (port)
      PortNorth: y++;
      PortEast: x++;
      PortSouth: y--;
      PortWest: x--;
      default: return here;
    endcase
    if (x < 0 || x >= width || y < 0 || y >= height) return -1;
    return y * width + x;
  endfunction

  // The router is driven with what the testbench sees on its links in a cycle,
  // and predicts what its registers put on the links in the next one.
  class gx_router_ref #(
    int PayloadWidth = 288
  );
    typedef logic [PayloadWidth-1:0] payload_t;

    typedef struct {
      bit       head;
      bit       tail;
      int       dst;
      longint   packet;
      payload_t payload;
    } flit_t;

    int node;
    int mesh_x;
    int mesh_y;
    int depth;
    string errors[$];

    // Inputs of the cycle
    bit                  arrive_valid[NumPorts];
    int                  arrive_vc[NumPorts];
    flit_t               arrive_flit[NumPorts];
    bit [NumVcs-1:0]     credit_in[NumPorts];
    bit [NumBulkVcs-1:0] request_in[NumPorts];
    bit                  enable[NumPorts];
    int                  timeout;

    // Results of the cycle, on the wires in the next one
    bit                  sent_valid[NumPorts];
    int                  sent_vc[NumPorts];
    flit_t               sent_flit[NumPorts];
    bit [NumVcs-1:0]     credit_out[NumPorts];
    bit [NumBulkVcs-1:0] request_out[NumPorts];

    // Input units
    flit_t  buffer[NumPorts][NumVcs][$];
    bit     active[NumPorts][NumVcs];
    int     open_dst[NumPorts][NumVcs];
    longint open_packet[NumPorts][NumVcs];
    int     input_last[NumPorts][2];

    // Output units
    int credit[NumPorts][NumVcs];
    bit owned[NumPorts][NumVcs];
    int owner[NumPorts][NumVcs];
    bit head_sent[NumPorts][NumVcs];
    int vc_alloc_last[NumPorts][NumVcs];

    // Link schedulers
    int critical_last[NumPorts];
    int last_vc[NumPorts];
    int anchor[NumPorts];
    int last_anchor[NumPorts];
    int stall[NumPorts];
    bit blocked[NumPorts][NumBulkVcs];

    // Event counts for the test report
    longint anchors_set;
    longint timeouts;

    function new(int node, int mesh_x, int mesh_y, int depth);
      this.node = node;
      this.mesh_x = mesh_x;
      this.mesh_y = mesh_y;
      this.depth = depth;
      reset();
    endfunction

    function void reset();
      for (int port = 0; port < NumPorts; port++) begin
        input_last[port][0] = 2;
        input_last[port][1] = 3;
        critical_last[port] = 2;
        last_vc[port] = NumVcs - 1;
        anchor[port] = NoVc;
        last_anchor[port] = 3;
        stall[port] = 0;
        sent_valid[port] = 0;
        credit_out[port] = '0;
        request_out[port] = '0;
        arrive_valid[port] = 0;
        credit_in[port] = '0;
        request_in[port] = '0;
        enable[port] = 0;
        for (int bulk = 0; bulk < NumBulkVcs; bulk++) blocked[port][bulk] = 0;
        for (int vc = 0; vc < NumVcs; vc++) begin
          buffer[port][vc].delete();
          active[port][vc] = 0;
          open_dst[port][vc] = -1;
          open_packet[port][vc] = -1;
          credit[port][vc] = depth;
          owned[port][vc] = 0;
          owner[port][vc] = -1;
          head_sent[port][vc] = 0;
          vc_alloc_last[port][vc] = NumPorts - 1;
        end
      end
      anchors_set = 0;
      timeouts = 0;
    endfunction

    function bit holds_tail(int port, int vc);
      for (int index = 0; index < buffer[port][vc].size(); index++) begin
        if (buffer[port][vc][index].tail) return 1;
      end
      return 0;
    endfunction

    function bit idle();
      for (int port = 0; port < NumPorts; port++) begin
        if (anchor[port] != NoVc || blocked[port][0] || blocked[port][1]) return 0;
        for (int vc = 0; vc < NumVcs; vc++) begin
          if (buffer[port][vc].size() != 0 || active[port][vc] || owned[port][vc]) return 0;
          if (credit[port][vc] != depth) return 0;
        end
      end
      return 1;
    endfunction

    // State of the router for a failure report
    function string describe();
      string text;
      text = $sformatf("router %0d reference state:", node);
      for (int port = 0; port < NumPorts; port++) begin
        text = {text, $sformatf("\n  port %0d: anchor %0d last %0d stall %0d blocked %0d%0d last_vc %0d input_last %0d %0d",
                                port, anchor[port], last_anchor[port], stall[port],
                                blocked[port][1], blocked[port][0], last_vc[port],
                                input_last[port][0], input_last[port][1])};
        for (int vc = 0; vc < NumVcs; vc++) begin
          text = {text, $sformatf("\n    vc %0d: in %0d flits%s active %0d | out credit %0d owned %0d owner %0d head_sent %0d",
                                  vc, buffer[port][vc].size(),
                                  buffer[port][vc].size() == 0 ? "" :
                                  $sformatf(" (front %s%s of %0d to %0d)",
                                            buffer[port][vc][0].head ? "head" : "body",
                                            buffer[port][vc][0].tail ? " tail" : "",
                                            buffer[port][vc][0].packet, buffer[port][vc][0].dst),
                                  active[port][vc], credit[port][vc], owned[port][vc],
                                  owner[port][vc], head_sent[port][vc])};
        end
      end
      return text;
    endfunction

    function void error(string message);
      errors.push_back($sformatf("router %0d: %s", node, message));
    endfunction

    // Anchor in force at each output in this cycle
    int in_force[NumPorts];

    // Input stage key: critical, then anchored, then non-speculative
    function int input_key(int port, int v, bit ready);
      bit critical;
      bit anchored;
      critical = gx_vc_is_crit(gx_vc_t'(v));
      anchored = active[port][v] && in_force[xy_port(mesh_x, node, buffer[port][v][0].dst)] == v;
      if (critical) return 4;
      return 2 * int'(anchored) + int'(ready);
    endfunction

    // One clock cycle
    function void step();
      int route[NumPorts][NumVcs];
      bit nonspec[NumPorts][NumVcs];
      bit spec[NumPorts][NumVcs];
      bit tail_held[NumPorts][NumVcs];
      int vc_alloc_winner[NumPorts][NumVcs];
      int candidate[NumPorts][NumVcs];
      int grant[NumPorts];
      bit grant_by_rr[NumPorts];
      int next_anchor[NumPorts];
      logic [7:0] eligible;
      int key;
      int best;
      int pick;
      int input_port;
      int vc;
      int bulk;
      bit stalled;
      bit expired;
      flit_t flit;
      gx_head_t head;

      // Anchors in force: the registered one, or a candidate of registered state alone
      for (int port = 0; port < NumPorts; port++) begin
        in_force[port] = anchor[port];
        if (anchor[port] != NoVc) continue;
        eligible = '0;
        for (int index = 0; index < NumBulkVcs; index++) begin
          vc = 2 * index + 1;
          eligible[index] = enable[port] && owned[port][vc] && head_sent[port][vc]
              && !blocked[port][index] && (port == Local || request_in[port][index]);
        end
        if (eligible[1:0] != '0) begin
          in_force[port] = 2 * round_robin(bulk_index(last_anchor[port]), NumBulkVcs, eligible) + 1;
        end
      end

      // Requests from the input VCs
      for (int port = 0; port < NumPorts; port++) begin
        for (int v = 0; v < NumVcs; v++) begin
          route[port][v] = -1;
          nonspec[port][v] = 0;
          spec[port][v] = 0;
          tail_held[port][v] = holds_tail(port, v);
          if (buffer[port][v].size() == 0) continue;
          route[port][v] = xy_port(mesh_x, node, buffer[port][v][0].dst);
          if (active[port][v]) begin
            nonspec[port][v] = credit[route[port][v]][v] > 0;
          end else if (buffer[port][v][0].head) begin
            spec[port][v] = !owned[route[port][v]][v] && credit[route[port][v]][v] == depth;
          end else begin
            error($sformatf("input %0d vc %0d: body flit at the front of an inactive VC", port, v));
          end
        end
      end

      // VC allocation, one input port per output VC
      for (int port = 0; port < NumPorts; port++) begin
        for (int v = 0; v < NumVcs; v++) begin
          eligible = '0;
          for (int source = 0; source < NumPorts; source++) begin
            eligible[source] = spec[source][v] && route[source][v] == port;
          end
          vc_alloc_winner[port][v] = round_robin(vc_alloc_last[port][v], NumPorts, eligible);
          candidate[port][v] = -1;
        end
      end

      // Input stage, highest key first and round robin among equal keys
      for (int port = 0; port < NumPorts; port++) begin
        best = -1;
        for (int v = 0; v < NumVcs; v++) begin
          if (!nonspec[port][v] && !spec[port][v]) continue;
          key = input_key(port, v, nonspec[port][v]);
          if (key > best) best = key;
        end
        if (best < 0) continue;
        eligible = '0;
        for (int v = 0; v < NumVcs; v++) begin
          if (!nonspec[port][v] && !spec[port][v]) continue;
          key = input_key(port, v, nonspec[port][v]);
          eligible[v] = key == best;
        end
        // Keys above the bulk ones are critical, and each class keeps its own pointer.
        // A non-speculative bulk body flit of the VC granted last keeps the input, while
        // anchored requests go by round robin.
        if (best >= 4) pick = round_robin(input_last[port][0], NumVcs, eligible & 8'b0101);
        else if (best == 1 && eligible[input_last[port][1]]
                 && !buffer[port][input_last[port][1]][0].head) pick = input_last[port][1];
        else pick = round_robin(input_last[port][1], NumVcs, eligible & 8'b1010);
        if (nonspec[port][pick] || vc_alloc_winner[route[port][pick]][pick] == port) begin
          candidate[route[port][pick]][pick] = port;
        end
      end

      // Link scheduler: critical, then the anchored VC, then round robin
      for (int port = 0; port < NumPorts; port++) begin
        grant[port] = NoVc;
        grant_by_rr[port] = 0;
        eligible = '0;
        for (int v = 0; v < NumVcs; v++) eligible[v] = candidate[port][v] >= 0;
        if (eligible[0] || eligible[2]) begin
          grant[port] = round_robin(critical_last[port], NumVcs, eligible & 8'b0101);
        end else if (in_force[port] != NoVc && eligible[in_force[port]]) begin
          grant[port] = in_force[port];
        end else if (eligible != '0) begin
          // Body flits before new heads
          logic [7:0] body;
          body = '0;
          for (int v = 0; v < NumVcs; v++) begin
            if (eligible[v]) body[v] = !buffer[candidate[port][v]][v][0].head;
          end
          grant[port] = round_robin(last_vc[port], NumVcs, body != '0 ? body : eligible);
          grant_by_rr[port] = 1;
        end
      end

      // Anchor set and release, from this cycle's registered state
      for (int port = 0; port < NumPorts; port++) begin
        next_anchor[port] = anchor[port];
        if (anchor[port] == NoVc) begin
          eligible = '0;
          for (int index = 0; index < NumBulkVcs; index++) begin
            vc = 2 * index + 1;
            // On the last hop also a head granted in this cycle
            eligible[index] = enable[port] && !blocked[port][index]
                && (owned[port][vc] && head_sent[port][vc] && (port == Local || request_in[port][index])
                    || port == Local && grant[port] == vc && candidate[port][vc] >= 0
                       && buffer[candidate[port][vc]][vc][0].head)
                && !(candidate[port][vc] >= 0 && buffer[candidate[port][vc]][vc][0].tail);
          end
          if (eligible[1:0] != '0) begin
            bulk = round_robin(bulk_index(last_anchor[port]), NumBulkVcs, eligible);
            next_anchor[port] = 2 * bulk + 1;
            last_anchor[port] = 2 * bulk + 1;
            stall[port] = 0;
            anchors_set++;
          end
        end else begin
          vc = anchor[port];
          input_port = owner[port][vc];
          stalled = input_port < 0 || buffer[input_port][vc].size() == 0 || credit[port][vc] == 0;
          expired = stalled && stall[port] + 1 >= ((timeout < 1) ? 1 : timeout);
          stall[port] = stalled ? stall[port] + 1 : 0;
          if (grant[port] == vc && buffer[candidate[port][vc]][vc][0].tail) begin
            next_anchor[port] = NoVc;
          end else if (expired) begin
            next_anchor[port] = NoVc;
            blocked[port][bulk_index(vc)] = 1;
            timeouts++;
          end else if (!enable[port]) begin
            next_anchor[port] = NoVc;
          end
        end
      end

      // Upstream requests, registered, on the input port that owns the VC
      for (int port = 0; port < NumPorts; port++) request_out[port] = '0;
      for (int port = 0; port < NumPorts; port++) begin
        vc = next_anchor[port];
        if (vc == NoVc) continue;
        input_port = owner[port][vc];
        if (input_port < 0) input_port = vc_alloc_winner[port][vc];
        if (input_port < 0) begin
          error($sformatf("port %0d anchors vc %0d that it does not own", port, vc));
          continue;
        end
        if (!tail_held[input_port][vc]) request_out[input_port][bulk_index(vc)] = 1'b1;
      end

      // VC allocation grants
      for (int port = 0; port < NumPorts; port++) begin
        for (int v = 0; v < NumVcs; v++) begin
          input_port = vc_alloc_winner[port][v];
          if (input_port < 0) continue;
          active[input_port][v] = 1;
          owned[port][v] = 1;
          owner[port][v] = input_port;
          vc_alloc_last[port][v] = input_port;
        end
      end

      // Switch grants into the switch traversal registers
      for (int port = 0; port < NumPorts; port++) begin
        credit_out[port] = '0;
      end
      for (int port = 0; port < NumPorts; port++) begin
        sent_valid[port] = grant[port] != NoVc;
        sent_vc[port] = grant[port];
        if (!sent_valid[port]) continue;
        vc = grant[port];
        input_port = candidate[port][vc];
        flit = buffer[input_port][vc].pop_front();
        if (flit.head) begin
          head = gx_head_t'(flit.payload[HeadWidth-1:0]);
          head.port = (port == Local) ? PortLocal
                                      : gx_port_e'(xy_port(mesh_x, beyond(mesh_x, mesh_y, node, port), flit.dst));
          flit.payload[HeadWidth-1:0] = head;
        end
        sent_flit[port] = flit;
        credit[port][vc]--;
        credit_out[input_port][vc] = 1'b1;
        input_last[input_port][vc % 2] = vc;
        if (gx_vc_is_crit(gx_vc_t'(vc))) critical_last[port] = vc;
        else if (grant_by_rr[port]) last_vc[port] = vc;
        if (flit.head) head_sent[port][vc] = 1;
        if (flit.tail) begin
          head_sent[port][vc] = 0;
          owned[port][vc] = 0;
          owner[port][vc] = -1;
          active[input_port][vc] = 0;
          if (!gx_vc_is_crit(gx_vc_t'(vc))) blocked[port][bulk_index(vc)] = 0;
        end
      end

      // Credits and flits arriving at the end of the cycle
      for (int port = 0; port < NumPorts; port++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!credit_in[port][v]) continue;
          credit[port][v]++;
          if (credit[port][v] > depth) begin
            error($sformatf("port %0d vc %0d: credit beyond %0d", port, v, depth));
          end
        end
        if (arrive_valid[port]) begin
          vc = arrive_vc[port];
          flit = arrive_flit[port];
          if (flit.head) begin
            open_dst[port][vc] = flit.dst;
            open_packet[port][vc] = flit.packet;
          end else begin
            flit.dst = open_dst[port][vc];
            flit.packet = open_packet[port][vc];
          end
          if (buffer[port][vc].size() >= depth) begin
            error($sformatf("input %0d vc %0d: flit arrives on a full VC", port, vc));
          end
          buffer[port][vc].push_back(flit);
        end
      end

      for (int port = 0; port < NumPorts; port++) anchor[port] = next_anchor[port];
    endfunction

  endclass

endpackage

// Behavioural surroundings of one allocator: input VCs, upstream links, output VCs, downstream
package gx_alloc_env_pkg;

class gx_alloc_env;
  localparam int Ports = gx_pkg::NumPorts;
  localparam int Vcs = gx_pkg::NumVcs;
  localparam int Local = int'(gx_pkg::PortLocal);

  // Traffic modes
  typedef enum int {
    ModeUniform,
    ModeContention,
    ModeCritical,
    ModeMixed
  } mode_e;

  int depth;
  mode_e mode;
  mode_e phase;
  bit anchoring;
  longint cycle;

  // Flits are kept as {route, tail, head} in the low bits of an int
  int fifo[Ports][Vcs][$];
  bit active[Ports][Vcs];
  int latched[Ports][Vcs];

  // Upstream side of each input port
  int up_credit[Ports][Vcs];
  longint up_credit_due[Ports][Vcs][$];
  int up_left[Ports][Vcs];
  int up_route[Ports][Vcs];
  bit up_first[Ports][Vcs];
  longint arrival_due[Ports][$];
  int arrival_vc[Ports][$];
  int arrival_flit[Ports][$];

  // Output VCs and the buffers behind them
  int credit[Ports][Vcs];
  bit owned[Ports][Vcs];
  int owner[Ports][Vcs];
  longint downstream[Ports][Vcs][$];
  longint credit_due[Ports][Vcs][$];
  int stall_left[Ports];
  int burst_left;

  // Anchor sideband
  bit anchor_en[Ports];
  int anchor_timeout;
  bit down_req[Ports][2];
  bit in_packet[Ports][Vcs];
  longint head_cycle[Ports][Vcs];
  longint tail_cycle[Ports][Vcs];

  // Values driven in the current cycle
  int route_now[Ports][Vcs];
  int owner_now[Ports][Vcs];

  // Mode settings
  int load;
  int pop_rate;
  int stall_rate;
  int hot_port;
  int vc_weight[Vcs];

  function new(int vc_depth, mode_e traffic, bit anchor_test);
    depth = vc_depth;
    mode = traffic;
    anchoring = anchor_test;
    cycle = 0;
    anchor_timeout = 0;
    foreach (anchor_en[p]) anchor_en[p] = 1'b0;
    reset();
    set_phase(mode == ModeMixed ? ModeUniform : mode);
  endfunction

  static function int flit(bit head, bit tail, int route);
    return int'({route[2:0], tail, head});
  endfunction

  static function bit flit_head(int value);
    return value[0];
  endfunction

  static function bit flit_tail(int value);
    return value[1];
  endfunction

  static function int flit_route(int value);
    return int'(value[4:2]);
  endfunction

  function bit chance(int per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  // Everything behind the allocator in reset. Every link then sends at
  // full rate for a while, towards one port, so that the first arbitration
  // after reset has several requesters and the pointers' reset values show.
  function void reset();
    burst_left = 40;
    hot_port = $urandom_range(Local, 0);
    for (int p = 0; p < Ports; p++) begin
      arrival_due[p].delete();
      arrival_vc[p].delete();
      arrival_flit[p].delete();
      stall_left[p] = 0;
      down_req[p][0] = 1'b0;
      down_req[p][1] = 1'b0;
      for (int v = 0; v < Vcs; v++) begin
        fifo[p][v].delete();
        active[p][v] = 1'b0;
        latched[p][v] = $urandom_range(Local, 0);
        up_credit[p][v] = depth;
        up_credit_due[p][v].delete();
        up_left[p][v] = 0;
        up_route[p][v] = 0;
        up_first[p][v] = 1'b0;
        credit[p][v] = depth;
        owned[p][v] = 1'b0;
        owner[p][v] = $urandom_range(Local, 0);
        downstream[p][v].delete();
        credit_due[p][v].delete();
        in_packet[p][v] = 1'b0;
        head_cycle[p][v] = 0;
        tail_cycle[p][v] = -10;
        route_now[p][v] = 0;
        owner_now[p][v] = 0;
      end
    end
  endfunction

  function void set_phase(mode_e next);
    phase = next;
    case (next)
      ModeContention: begin
        load = 850;
        pop_rate = 500;
        stall_rate = 4;
        vc_weight = '{1, 3, 1, 3};
        hot_port = $urandom_range(Local, 0);
      end
      ModeCritical: begin
        load = 750;
        pop_rate = 700;
        stall_rate = 3;
        vc_weight = '{4, 1, 4, 1};
      end
      default: begin
        load = 600;
        pop_rate = 750;
        stall_rate = 3;
        vc_weight = '{1, 3, 1, 3};
      end
    endcase
  endfunction

  // Run-time settings of the anchor logic, drawn at start and at each reset
  function void draw_settings();
    int choices[7] = '{0, 1, 2, 3, 5, 8, 24};
    anchor_timeout = choices[$urandom_range(6, 0)];
    foreach (anchor_en[p]) anchor_en[p] = anchoring && chance(800);
  endfunction

  function int packet_length();
    int roll = $urandom_range(99, 0);
    if (roll < 25) return 1;
    if (roll < 45) return 17;
    return $urandom_range(16, 2);
  endfunction

  function int packet_route();
    if (burst_left > 0 && chance(500)) return hot_port;
    if (phase == ModeContention && chance(900)) return hot_port;
    return $urandom_range(Local, 0);
  endfunction

  function bit tail_held(int port, int vc);
    for (int k = 0; k < fifo[port][vc].size(); k++) if (flit_tail(fifo[port][vc][k])) return 1'b1;
    return 1'b0;
  endfunction

  // End of cycle: apply the grants of the cycle just checked
  function void apply(logic [Ports-1:0][Vcs-1:0] vc_alloc_grant, logic [Ports-1:0] out_grant_valid,
                      logic [Ports-1:0][1:0] out_grant_vc, logic [Ports-1:0][2:0] out_grant_in);
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < Vcs; v++) begin
        if (!vc_alloc_grant[i][v]) continue;
        active[i][v] = 1'b1;
        latched[i][v] = route_now[i][v];
        owned[route_now[i][v]][v] = 1'b1;
        owner[route_now[i][v]][v] = i;
      end
    end

    for (int p = 0; p < Ports; p++) begin
      int i;
      int v;
      int value;
      if (!out_grant_valid[p]) continue;
      i = int'(out_grant_in[p]);
      v = int'(out_grant_vc[p]);
      value = fifo[i][v].pop_front();
      if (flit_head(value)) begin
        latched[i][v] = flit_route(value);
        in_packet[p][v] = 1'b1;
        head_cycle[p][v] = cycle;
      end
      if (flit_tail(value)) begin
        active[i][v] = 1'b0;
        owned[p][v] = 1'b0;
        in_packet[p][v] = 1'b0;
        tail_cycle[p][v] = cycle;
      end
      credit[p][v]--;
      downstream[p][v].push_back(cycle + 2);
      up_credit_due[i][v].push_back(cycle + 2);
    end
  endfunction

  // Start of the next cycle: credits, arrivals, upstream sends and sideband
  function void advance();
    cycle++;
    if (burst_left > 0) burst_left--;
    if (mode == ModeMixed && cycle % 1000 == 0) set_phase(mode_e'($urandom_range(2, 0)));
    if (phase == ModeContention && cycle % 2000 == 0) hot_port = $urandom_range(Local, 0);

    // Output credits and the downstream buffers
    for (int p = 0; p < Ports; p++) begin
      if (stall_left[p] > 0) stall_left[p]--;
      else if (chance(stall_rate)) stall_left[p] = $urandom_range(40, 4);
      for (int v = 0; v < Vcs; v++) begin
        while (credit_due[p][v].size() > 0 && credit_due[p][v][0] <= cycle) begin
          void'(credit_due[p][v].pop_front());
          credit[p][v]++;
          if (credit[p][v] > depth) $fatal(1, "env: credit overflow on output %0d VC %0d", p, v);
        end
        if (stall_left[p] == 0 && downstream[p][v].size() > 0 && downstream[p][v][0] <= cycle &&
            chance(pop_rate)) begin
          void'(downstream[p][v].pop_front());
          credit_due[p][v].push_back(cycle + 2);
        end
      end
    end

    // Input buffers and the upstream credits
    for (int i = 0; i < Ports; i++) begin
      for (int v = 0; v < Vcs; v++) begin
        while (up_credit_due[i][v].size() > 0 && up_credit_due[i][v][0] <= cycle) begin
          void'(up_credit_due[i][v].pop_front());
          up_credit[i][v]++;
        end
      end
      while (arrival_due[i].size() > 0 && arrival_due[i][0] <= cycle) begin
        int v = arrival_vc[i].pop_front();
        void'(arrival_due[i].pop_front());
        fifo[i][v].push_back(arrival_flit[i].pop_front());
        if (fifo[i][v].size() > depth) $fatal(1, "env: input %0d VC %0d overflow", i, v);
      end
      send(i);
    end

    update_sideband();
  endfunction

  // One upstream flit per input link and cycle. A new packet starts only
  // when every credit of the VC is back, so a buffer holds one packet.
  function void send(int i);
    int weight[Vcs];
    int total = 0;
    int pick;
    int value;
    if (burst_left == 0 && !chance(load)) return;
    for (int v = 0; v < Vcs; v++) begin
      weight[v] = 0;
      if (up_left[i][v] > 0 ? up_credit[i][v] > 0 : up_credit[i][v] == depth)
        weight[v] = burst_left > 0 ? 4 - 3 * (v % 2) : vc_weight[v];
      total += weight[v];
    end
    if (total == 0) return;
    pick = $urandom_range(total - 1, 0);
    for (int v = 0; v < Vcs; v++) begin
      if (pick < weight[v]) begin
        pick = v;
        break;
      end
      pick -= weight[v];
    end

    if (up_left[i][pick] == 0) begin
      up_left[i][pick] = packet_length();
      up_route[i][pick] = packet_route();
      up_first[i][pick] = 1'b1;
    end
    value = flit(up_first[i][pick], up_left[i][pick] == 1, up_route[i][pick]);
    up_first[i][pick] = 1'b0;
    up_left[i][pick]--;
    up_credit[i][pick]--;
    arrival_due[i].push_back(cycle + (i == Local ? 1 : 2));
    arrival_vc[i].push_back(pick);
    arrival_flit[i].push_back(value);
  endfunction

  // Downstream anchor requests follow the packet that owns the output VC.
  // A request can rise three cycles after the head left, the earliest a
  // downstream last hop can anchor it, and may stay one cycle past the tail.
  function void update_sideband();
    for (int p = 0; p < Ports; p++) begin
      if (anchoring && chance(1)) anchor_en[p] = !anchor_en[p];
      for (int b = 0; b < 2; b++) begin
        int v = 2 * b + 1;
        if (!anchoring || p == Local) down_req[p][b] = chance(500);
        else if (in_packet[p][v] && cycle >= head_cycle[p][v] + 3)
          down_req[p][b] = down_req[p][b] ? !chance(30) : chance(250);
        else if (!in_packet[p][v] && cycle <= tail_cycle[p][v] + 1)
          down_req[p][b] = down_req[p][b] && chance(500);
        else down_req[p][b] = 1'b0;
      end
    end
  endfunction

  function bit waiting();
    for (int i = 0; i < Ports; i++)
      for (int v = 0; v < Vcs; v++) if (fifo[i][v].size() > 0) return 1'b1;
    return 1'b0;
  endfunction
endclass

endpackage

// Local link testbench
module gx_local_link_tb;
  import gx_pkg::*;

`ifdef GX_LARGE
  localparam gx_cfg_t Cfg = GxCfgLarge;
`else
  localparam gx_cfg_t Cfg = GxCfgSmall;
`endif
  localparam int PayloadBits = gx_payload_width(Cfg);
  localparam int Depth = Cfg.VcDepth;
  localparam int HalfPeriod = 5;
  localparam int StallLimit = 5000;

  typedef logic [PayloadBits-1:0] payload_t;

  typedef struct {
    gx_flit_ctl_t ctl;
    payload_t payload;
  } flit_t;

  // DUT ports
  logic clk;
  logic rst_n;
  logic [1:0] init_inj_valid;
  gx_flit_ctl_t [1:0] init_inj_ctl;
  logic [1:0][PayloadBits-1:0] init_inj_payload;
  logic [1:0] init_inj_ready;
  logic [1:0] tgt_inj_valid;
  gx_flit_ctl_t [1:0] tgt_inj_ctl;
  logic [1:0][PayloadBits-1:0] tgt_inj_payload;
  logic [1:0] tgt_inj_ready;
  gx_flit_ctl_t link_inj_ctl;
  payload_t link_inj_payload;
  gx_link_rev_t link_inj_rev;
  gx_flit_ctl_t link_ej_ctl;
  payload_t link_ej_payload;
  logic [NumVcs-1:0] link_ej_credit;
  gx_flit_ctl_t tgt_ej_ctl;
  payload_t tgt_ej_payload;
  logic [NumVcs-1:0] tgt_ej_credit;
  gx_flit_ctl_t rob_rsp_ctl;
  payload_t rob_rsp_payload;
  logic [NumVcs-1:0] rob_rsp_credit;

  gx_local_link #(.Cfg(Cfg)) dut (
    .clk,
    .rst_n,
    .init_inj_valid,
    .init_inj_ctl,
    .init_inj_payload,
    .init_inj_ready,
    .tgt_inj_valid,
    .tgt_inj_ctl,
    .tgt_inj_payload,
    .tgt_inj_ready,
    .link_inj_ctl,
    .link_inj_payload,
    .link_inj_rev,
    .link_ej_ctl,
    .link_ej_payload,
    .link_ej_credit,
    .tgt_ej_ctl,
    .tgt_ej_payload,
    .tgt_ej_credit,
    .rob_rsp_ctl,
    .rob_rsp_payload,
    .rob_rsp_credit
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Knobs
  string test_name;
  longint cycle_limit;
  bit sources_on;
  int gap_percent[NumVcs];
  int single_percent[NumVcs];
  int min_flits[NumVcs];
  int drain_percent[NumVcs];
  bit hold_drain[NumVcs];
  int credit_delay_max;
  int eject_percent;
  int receiver_percent;

  // Stream sources, index = VC (initiator 0 and 1, target 2 and 3)
  flit_t packet[NumVcs][$];
  bit presenting[NumVcs];
  flit_t shown[NumVcs];
  int gap[NumVcs];
  longint packets_started[NumVcs];

  // Injection model
  longint now;
  int credits[NumVcs];
  bit in_progress[NumVcs];
  int last_crit;
  int router_buf[NumVcs];
  longint credit_due[NumVcs][$];
  longint last_progress;

  // Ejection side: router output, target and reorder buffer inputs
  int ej_credits[NumVcs];
  flit_t ej_packet[NumVcs][$];
  int receiver_flits[NumVcs];
  longint receiver_due[NumVcs][$];
  flit_t ej_sent[NumVcs][$];

  // Statistics
  longint flits_in[NumVcs];
  longint tails_in[NumVcs];
  longint flits_out[NumVcs];
  int shared_cycles;
  int passed_stalled;
  int reads_passed_stalled;
  int anchored_first;
  int crit_conflicts;
  int head_waits;
  longint tails_while_held;

  function automatic void fail(string msg);
    $fatal(1, "cycle %0d: %s", now, msg);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic payload_t random_payload();
    payload_t d;
    for (int i = 0; i < (PayloadBits + 31) / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  function automatic void new_packet(ref flit_t pkt[$], input int vc, input int single,
                                     input int shortest);
    int flits = chance(single) ? 1 : $urandom_range(MaxPacketFlits, shortest);
    pkt.delete();
    for (int i = 0; i < flits; i++) begin
      flit_t f;
      f.ctl.valid = 1'b1;
      f.ctl.vc = gx_vc_t'(vc);
      f.ctl.head = i == 0;
      f.ctl.tail = i == flits - 1;
      f.payload = random_payload();
      pkt.push_back(f);
    end
  endfunction

  // ------------------------------------------------------------------
  // Injection: streams, the reference scheduler and the router's local input

  function automatic bit stream_valid(int v);
    return v < 2 ? init_inj_valid[v] : tgt_inj_valid[v-2];
  endfunction

  function automatic bit stream_ready(int v);
    return v < 2 ? init_inj_ready[v] : tgt_inj_ready[v-2];
  endfunction

  function automatic bit can_send(int v);
    return presenting[v] && credits[v] > 0 && (!shown[v].ctl.head || credits[v] == Depth);
  endfunction

  // VCs the local link may grant in this cycle, in its order of preference
  function automatic void allowed(output bit grant_ok[NumVcs], output bit must_grant);
    bit crit[NumVcs];
    bit any_crit = 0;
    bit body3 = can_send(3) && !shown[3].ctl.head;
    bit body1 = can_send(1) && !shown[1].ctl.head;
    bit head1 = can_send(1) && shown[1].ctl.head &&
        (!in_progress[3] || (shown[1].ctl.tail && credits[3] == 0));
    bit anchored1 = link_inj_rev.anchor_req[0] && !link_inj_rev.anchor_req[1];
    bit head3 = can_send(3) && shown[3].ctl.head && (!in_progress[1] || credits[1] == 0);
    grant_ok = '{default: 0};
    for (int v = 0; v < NumVcs; v += 2) begin
      crit[v] = can_send(v);
      any_crit |= crit[v];
    end
    must_grant = 1;
    if (any_crit) begin
      if (crit[0] && crit[2]) begin
        crit_conflicts++;
        if (last_crit < 0) begin
          grant_ok[0] = 1;
          grant_ok[2] = 1;
        end else begin
          grant_ok[2-last_crit] = 1;
        end
      end else begin
        grant_ok[0] = crit[0];
        grant_ok[2] = crit[2];
      end
    end else if (in_progress[1] && body1 && anchored1) begin
      grant_ok[1] = 1;
    end else if (in_progress[3] && body3) begin
      grant_ok[3] = 1;
    end else if (in_progress[1] && body1) begin
      grant_ok[1] = 1;
    end else if (head1 || head3) begin
      grant_ok[1] = head1;
      grant_ok[3] = head3;
    end else begin
      must_grant = 0;
    end
    if (presenting[3] && shown[3].ctl.head && !head3 && can_send(3)) head_waits++;
  endfunction

  function automatic void check_injection();
    int taken[$];
    bit grant_ok[NumVcs];
    bit must_grant;
    int v;
    for (int s = 0; s < NumVcs; s++) begin
      if (stream_ready(s) && !stream_valid(s))
        fail($sformatf("ready on stream of VC %0d with no flit presented", s));
      if (stream_ready(s) && stream_valid(s)) taken.push_back(s);
    end
    if (taken.size() > 1) fail($sformatf("%0d streams taken in one cycle", taken.size()));
    allowed(grant_ok, must_grant);
    if (taken.size() == 0) begin
      if (link_inj_ctl.valid) fail("flit on the local input with no stream taken");
      if (must_grant) fail("no flit sent although a stream may send");
      return;
    end
    v = taken[0];
    if (!link_inj_ctl.valid || link_inj_ctl !== shown[v].ctl || link_inj_payload !== shown[v].payload)
      fail($sformatf("local input flit differs from the taken flit of VC %0d", v));
    if (credits[v] == 0) fail($sformatf("flit sent on VC %0d without a credit", v));
    if (shown[v].ctl.head && credits[v] != Depth)
      fail($sformatf("head sent on VC %0d with %0d of %0d credits", v, credits[v], Depth));
    if (!grant_ok[v])
      fail($sformatf("VC %0d granted against the order (progress %b, credits %0d %0d %0d %0d, last critical %0d)",
                     v, {in_progress[3], in_progress[2], in_progress[1], in_progress[0]}, credits[0],
                     credits[1], credits[2], credits[3], last_crit));
    if (v == 3 && shown[3].ctl.head && in_progress[1]) passed_stalled++;
    if (v == 1 && shown[1].ctl.head && in_progress[3]) reads_passed_stalled++;
    if (v == 1 && !shown[1].ctl.head && in_progress[3] && can_send(3)) anchored_first++;
    if (in_progress[1] && in_progress[3]) shared_cycles++;
    if (v % 2 == 0) last_crit = v;
    credits[v]--;
    in_progress[v] = !shown[v].ctl.tail;
    router_buf[v]++;
    if (router_buf[v] > Depth) fail($sformatf("local input buffer of VC %0d overflows", v));
    flits_in[v]++;
    if (shown[v].ctl.tail) begin
      tails_in[v]++;
      if (v == 3 && hold_drain[1]) tails_while_held++;
    end
    presenting[v] = 0;
    last_progress = now;
  endfunction

  function automatic void take_inj_credits();
    for (int v = 0; v < NumVcs; v++)
      if (link_inj_rev.credit[v]) begin
        credits[v]++;
        if (credits[v] > Depth) fail("test bench returned more credits than flits");
      end
  endfunction

  function automatic void drive_streams();
    for (int v = 0; v < NumVcs; v++) begin
      if (!presenting[v]) begin
        if (packet[v].size() > 0) begin
          presenting[v] = 1;
        end else if (gap[v] > 0) begin
          gap[v]--;
        end else if (sources_on) begin
          if (chance(gap_percent[v])) begin
            gap[v] = $urandom_range(8);
          end else begin
            new_packet(packet[v], v, single_percent[v], min_flits[v]);
            presenting[v] = 1;
            packets_started[v]++;
          end
        end
        if (presenting[v]) shown[v] = packet[v].pop_front();
      end
      if (v < 2) begin
        init_inj_valid[v] <= presenting[v];
        init_inj_ctl[v] <= presenting[v] ? shown[v].ctl : '0;
        init_inj_payload[v] <= presenting[v] ? shown[v].payload : random_payload();
      end else begin
        tgt_inj_valid[v-2] <= presenting[v];
        tgt_inj_ctl[v-2] <= presenting[v] ? shown[v].ctl : '0;
        tgt_inj_payload[v-2] <= presenting[v] ? shown[v].payload : random_payload();
      end
    end
  endfunction

  // The router's local input frees one flit a cycle and returns its credit later
  function automatic void drive_router();
    int ready[$];
    gx_link_rev_t rev;
    for (int v = 0; v < NumVcs; v++)
      if (router_buf[v] > 0 && !hold_drain[v] && chance(drain_percent[v])) ready.push_back(v);
    if (ready.size() > 0) begin
      int v = ready[$urandom_range(ready.size() - 1)];
      longint due = now + 2 + $urandom_range(credit_delay_max);
      router_buf[v]--;
      if (credit_due[v].size() > 0 && credit_due[v][$] >= due) due = credit_due[v][$] + 1;
      credit_due[v].push_back(due);
    end
    rev.credit = '0;
    rev.anchor_req = 2'($urandom);
    for (int v = 0; v < NumVcs; v++)
      if (credit_due[v].size() > 0 && credit_due[v][0] <= now + 1) begin
        void'(credit_due[v].pop_front());
        rev.credit[v] = 1'b1;
      end
    link_inj_rev <= rev;
  endfunction

  // ------------------------------------------------------------------
  // Ejection: router output passed to both receivers, and credits ORed back

  function automatic void check_ejection();
    int v = int'(link_ej_ctl.vc);
    bit to_rob = link_ej_ctl.vc[1];
    flit_t f;
    if (link_ej_credit !== (tgt_ej_credit | rob_rsp_credit))
      fail($sformatf("ejection credit %b, target raised %b and reorder buffer %b", link_ej_credit,
                     tgt_ej_credit, rob_rsp_credit));
    for (int c = 0; c < NumVcs; c++)
      if (link_ej_credit[c]) begin
        ej_credits[c]++;
        if (ej_credits[c] > Depth) fail($sformatf("ejection credit count of VC %0d above VcDepth", c));
      end
    if (tgt_ej_ctl !== link_ej_ctl || rob_rsp_ctl !== link_ej_ctl)
      fail($sformatf("ejected control %p not passed unchanged (target %p, reorder buffer %p)",
                     link_ej_ctl, tgt_ej_ctl, rob_rsp_ctl));
    if (!link_ej_ctl.valid) return;
    if (tgt_ej_payload !== link_ej_payload || rob_rsp_payload !== link_ej_payload)
      fail($sformatf("VC %0d payload not passed unchanged to both receivers", v));

    // The receiver that owns the VC takes the flit from its own port
    f = ej_sent[v].pop_front();
    if (to_rob ? (rob_rsp_ctl.valid !== 1'b1 || rob_rsp_payload !== f.payload) :
                 (tgt_ej_ctl.valid !== 1'b1 || tgt_ej_payload !== f.payload))
      fail($sformatf("VC %0d flit out of order or changed at the %s", v,
                     to_rob ? "reorder buffer" : "target"));
    receiver_flits[v]++;
    if (receiver_flits[v] > Depth) fail($sformatf("receiver buffer of VC %0d overflows", v));
    flits_out[v]++;
    last_progress = now;
  endfunction

  function automatic void drive_ejection();
    int choice[$];
    int v;
    flit_t f;
    logic [NumVcs-1:0] credit = '0;
    for (int c = 0; c < NumVcs; c++) begin
      if (ej_packet[c].size() == 0 && sources_on && chance(20)) begin
        if (ej_credits[c] == Depth) new_packet(ej_packet[c], c, 30, 2);
      end
      if (ej_packet[c].size() > 0 && ej_credits[c] > 0 &&
          (!ej_packet[c][0].ctl.head || ej_credits[c] == Depth))
        choice.push_back(c);
    end
    if (choice.size() > 0 && chance(eject_percent)) begin
      v = choice[$urandom_range(choice.size() - 1)];
      f = ej_packet[v].pop_front();
      ej_credits[v]--;
      ej_sent[v].push_back(f);
      link_ej_ctl <= f.ctl;
      link_ej_payload <= f.payload;
    end else begin
      link_ej_ctl <= '0;
      link_ej_payload <= random_payload();
    end
    for (int c = 0; c < NumVcs; c++) begin
      if (receiver_flits[c] > 0 && chance(receiver_percent)) begin
        longint due = now + 2 + $urandom_range(credit_delay_max);
        receiver_flits[c]--;
        if (receiver_due[c].size() > 0 && receiver_due[c][$] >= due) due = receiver_due[c][$] + 1;
        receiver_due[c].push_back(due);
      end
      if (receiver_due[c].size() > 0 && receiver_due[c][0] <= now + 1) begin
        void'(receiver_due[c].pop_front());
        credit[c] = 1'b1;
      end
    end
    // Each receiver credits its own VCs only
    tgt_ej_credit <= {2'b00, credit[1:0]};
    rob_rsp_credit <= {credit[3:2], 2'b00};
  endfunction

  // ------------------------------------------------------------------
  // Clock and reset

  function automatic void clear_model();
    for (int v = 0; v < NumVcs; v++) begin
      packet[v].delete();
      presenting[v] = 0;
      gap[v] = 0;
      credits[v] = Depth;
      in_progress[v] = 0;
      router_buf[v] = 0;
      credit_due[v].delete();
      ej_credits[v] = Depth;
      ej_packet[v].delete();
      receiver_flits[v] = 0;
      receiver_due[v].delete();
      ej_sent[v].delete();
      hold_drain[v] = 0;
    end
    last_crit = -1;
  endfunction

  function automatic void drive_idle();
    init_inj_valid <= '0;
    init_inj_ctl <= '0;
    tgt_inj_valid <= '0;
    tgt_inj_ctl <= '0;
    link_inj_rev <= '0;
    link_ej_ctl <= '0;
    tgt_ej_credit <= '0;
    rob_rsp_credit <= '0;
  endfunction

  always @(posedge clk) begin
    now++;
    if (now > cycle_limit) fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
    if (!rst_n) begin
      drive_idle();
    end else begin
      if (now - last_progress > StallLimit && sources_on) fail("no flit moved for too long");
      check_injection();
      take_inj_credits();
      check_ejection();
      drive_streams();
      drive_router();
      drive_ejection();
    end
  end

  task automatic reset_dut(int cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    last_progress = now;
  endtask

  task automatic default_knobs();
    sources_on = 1;
    for (int v = 0; v < NumVcs; v++) begin
      gap_percent[v] = 40;
      single_percent[v] = 30;
      min_flits[v] = 2;
      drain_percent[v] = 60;
    end
    credit_delay_max = 6;
    eject_percent = 70;
    receiver_percent = 60;
  endtask

  // Let every stream finish its packet and every credit come home
  task automatic drain();
    sources_on = 0;
    for (int v = 0; v < NumVcs; v++) hold_drain[v] = 0;
    repeat (2000) begin
      bit done = 1;
      @(posedge clk);
      for (int v = 0; v < NumVcs; v++)
        if (presenting[v] || packet[v].size() > 0 || credits[v] != Depth || ej_credits[v] != Depth ||
            ej_packet[v].size() > 0)
          done = 0;
      if (done) return;
    end
    fail("streams or credits did not drain");
  endtask

  // Long VC 1 packets stall in the router while VC 3 responses keep flowing
  task automatic test_deadlock();
    single_percent = '{30, 0, 30, 10};
    min_flits[1] = Depth + 2;
    gap_percent = '{70, 0, 60, 20};
    for (int round = 0; round < 4; round++) begin
      longint tails_before;
      longint start;
      wait (in_progress[1] && packet[1].size() >= Depth);
      hold_drain[1] = 1;
      start = now;
      tails_before = tails_in[3];
      repeat (1500) @(posedge clk);
      if (credits[1] != 0 || !in_progress[1]) fail("VC 1 packet did not stall without credit");
      if (tails_in[3] - tails_before < 20)
        fail($sformatf("only %0d VC 3 packets passed a stalled VC 1 packet in %0d cycles",
                       tails_in[3] - tails_before, now - start));
      hold_drain[1] = 0;
      repeat (500) @(posedge clk);
    end
    if (passed_stalled == 0) fail("no VC 3 head started beside a stalled VC 1 packet");
  endtask

  initial begin
    longint cycles;
    rst_n = 1'b1;
    now = 0;
    last_progress = 0;
    shared_cycles = 0;
    passed_stalled = 0;
    reads_passed_stalled = 0;
    anchored_first = 0;
    crit_conflicts = 0;
    head_waits = 0;
    tails_while_held = 0;
    for (int v = 0; v < NumVcs; v++) begin
      flits_in[v] = 0;
      tails_in[v] = 0;
      flits_out[v] = 0;
      packets_started[v] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    cycle_limit = 4 * cycles + 20000;
    init_inj_valid = '0;
    init_inj_ctl = '0;
    init_inj_payload = '0;
    tgt_inj_valid = '0;
    tgt_inj_ctl = '0;
    tgt_inj_payload = '0;
    link_inj_rev = '0;
    link_ej_ctl = '0;
    link_ej_payload = '0;
    tgt_ej_credit = '0;
    rob_rsp_credit = '0;
    default_knobs();
    clear_model();
    #1 rst_n = 1'b0;
    reset_dut(5);
    case (test_name)
      "random": begin
        repeat (cycles / 2) @(posedge clk);
        reset_dut(3);
        drain_percent = '{40, 25, 60, 35};
        credit_delay_max = 12;
        repeat (cycles / 2) @(posedge clk);
      end
      "deadlock": test_deadlock();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    for (int v = 0; v < NumVcs; v++)
      if (flits_in[v] == 0 || flits_out[v] == 0) fail($sformatf("no traffic on VC %0d", v));
    $display("flits injected %0d %0d %0d %0d, ejected %0d %0d %0d %0d", flits_in[0], flits_in[1],
             flits_in[2], flits_in[3], flits_out[0], flits_out[1], flits_out[2], flits_out[3]);
    $display("cycles with both bulk packets in progress %0d, VC 3 heads beside a stalled VC 1 packet %0d",
             shared_cycles, passed_stalled);
    $display("critical conflicts %0d, cycles a VC 3 head waited for VC 1 %0d", crit_conflicts,
             head_waits);
    $display("one-flit VC 1 packets beside a stalled VC 3 packet %0d, VC 1 flits sent first by its anchor %0d",
             reads_passed_stalled, anchored_first);
    if (test_name == "random" && (reads_passed_stalled == 0 || anchored_first == 0))
      fail("the random run never sent a VC 1 packet beside a stalled VC 3 packet or by its anchor");
    $display("TEST PASSED");
    $finish;
  end

endmodule

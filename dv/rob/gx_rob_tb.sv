// Reorder buffer testbench against the C reference model
module gx_rob_tb;
  import gx_pkg::*;

`ifdef GX_LARGE
  localparam gx_cfg_t Cfg = GxCfgLarge;
`else
  localparam gx_cfg_t Cfg = GxCfgSmall;
`endif
  localparam int FlitWidth = Cfg.FlitWidth;
  localparam int PayloadWidth = gx_payload_width(Cfg);
  localparam int DataWords = FlitWidth / 32;
  localparam int PayloadWords = (PayloadWidth + 31) / 32;
  localparam int Ids = Cfg.NumIds;
  localparam int Depth = Cfg.VcDepth;
  localparam int Slots = Cfg.RobSlots;
  localparam int SlotShare = (Cfg.RobSlots / 4 > 16) ? Cfg.RobSlots / 4 : 16;
  localparam int ReadTagShare = Cfg.ReadTags / 8;
  localparam int WriteTagShare = Cfg.WriteTags / 8;
  localparam int FloorSlots = 16;
  localparam int BeatsWidth = 10;
  localparam int OutputQueue = 3;
  localparam int Targets = 4;
  localparam int HalfPeriod = 5;
  localparam int StarveLimit = 64;
  localparam int QuietLimit = 5000;
  localparam int AgeLimit = 200;

  localparam logic [1:0] RespOkay = 2'd0;

  // Model verdicts and statistics, in the model's order
  localparam int VerdictRefuse = 0;
  localparam int VerdictGrant = 2;

  localparam int StatRdGrants = 0;
  localparam int StatRdMustGrant = 1;
  localparam int StatRdMustRefuse = 2;
  localparam int StatRdEither = 3;
  localparam int StatRdRefusedExact = 4;
  localparam int StatRdFloorGrants = 5;
  localparam int StatWrGrants = 6;
  localparam int StatWrRefused = 7;
  localparam int StatRBeats = 8;
  localparam int StatRErrorBeats = 9;
  localparam int StatRDecerrBeats = 10;
  localparam int StatRBursts = 11;
  localparam int StatBResponses = 12;
  localparam int StatBErrors = 13;
  localparam int StatMinFreeSlots = 14;
  localparam int StatMinFreeTags = 15;
  localparam int StatGrantChecks = 16;
  localparam int StatGrantChecksQueued = 17;
  localparam int StatPriorityChecks = 18;
  localparam int StatFastGrants = 19;
  localparam int StatAfterFastChecks = 20;

  `include "gx_rob_ref_dpi.svh"

  // Initiator side: one AXI burst, split into packets
  class read_burst;
    int id;
    bit crit;
    bit decerr;
    int arlen;
    int beats[$];
    int next;
    int presented;
    bit cancel;
    bit done;
    longint grant_cycles[$];
    int serials[$];
  endclass

  class write_burst;
    int id;
    bit crit;
    bit decerr;
    int presented;
    bit cancel;
    bit granted;
    bit done;
    int serial;
    longint grant_cycle;
  endclass

  // Network side: one response packet owed to the ROB
  class response;
    int serial;
    bit write;
    int tag;
    int id;
    bit crit;
    int beats;
    longint ready;
    bit held;
    int sent;
    longint flit_cycles[$];
  endclass

  // Handshake log entry for the latency checks
  typedef struct {
    int id;
    longint shown;
    longint taken;
    bit last;
  } handshake_t;

  // DUT ports
  logic                    clk;
  logic                    rst_n;
  logic                    rd_req_valid;
  logic                    rd_req_ready;
  logic [LocalIdWidth-1:0] rd_req_id;
  logic                    rd_req_crit;
  logic                    rd_req_first;
  logic                    rd_req_last;
  logic                    rd_req_decerr;
  logic [   BeatsWidth-1:0] rd_req_beats_m1;
  logic [    TagWidth-1:0] rd_req_tag;
  logic                    rd_room;
  logic                    rd_fast_try;
  logic                    rd_fast_valid;
  logic                    rd_fast_crit;
  logic [LocalIdWidth-1:0] rd_fast_id;
  logic                    rd_fast_last;
  logic [   BeatsWidth-1:0] rd_fast_beats_m1;
  logic                    rd_grant_possible;
  logic                    wr_req_valid;
  logic                    wr_req_ready;
  logic [LocalIdWidth-1:0] wr_req_id;
  logic                    wr_req_crit;
  logic                    wr_req_decerr;
  logic [    TagWidth-1:0] wr_req_tag;
  gx_flit_ctl_t            rsp_ctl;
  logic [PayloadWidth-1:0] rsp_payload;
  logic [      NumVcs-1:0] rsp_credit;
  logic                    r_valid;
  logic                    r_ready;
  logic [Ids-1:0][Cfg.AxiIdWidth-1:0] r_id_table;
  logic [Ids-1:0][Cfg.AxiIdWidth-1:0] b_id_table;
  logic [LocalIdWidth-1:0] r_id;
  logic [Cfg.AxiIdWidth-1:0] r_axi_id;
  logic [   FlitWidth-1:0] r_data;
  logic [             1:0] r_resp;
  logic                    r_last;
  logic                    b_valid;
  logic                    b_ready;
  logic [LocalIdWidth-1:0] b_id;
  logic [Cfg.AxiIdWidth-1:0] b_axi_id;
  logic [             1:0] b_resp;

  // A bulk first packet on offer to the fast port is granted whenever
  // rd_room is high, as the initiator does
  assign rd_fast_valid = rd_fast_try && rd_room;

  gx_rob #(
    .Cfg(Cfg)
  ) u_rob (
    .clk            (clk),
    .rst_n          (rst_n),
    .r_id_table     (r_id_table),
    .b_id_table     (b_id_table),
    .rd_req_valid   (rd_req_valid),
    .rd_req_ready   (rd_req_ready),
    .rd_req_id      (rd_req_id),
    .rd_req_crit    (rd_req_crit),
    .rd_req_first   (rd_req_first),
    .rd_req_last    (rd_req_last),
    .rd_req_decerr  (rd_req_decerr),
    .rd_req_beats_m1(rd_req_beats_m1),
    .rd_req_tag     (rd_req_tag),
    .rd_room        (rd_room),
    .rd_fast_valid  (rd_fast_valid),
    .rd_fast_crit   (rd_fast_crit),
    .rd_fast_id     (rd_fast_id),
    .rd_fast_last   (rd_fast_last),
    .rd_fast_beats_m1(rd_fast_beats_m1),
    .rd_grant_possible(rd_grant_possible),
    .wr_req_valid   (wr_req_valid),
    .wr_req_ready   (wr_req_ready),
    .wr_req_id      (wr_req_id),
    .wr_req_crit    (wr_req_crit),
    .wr_req_decerr  (wr_req_decerr),
    .wr_req_tag     (wr_req_tag),
    .rsp_ctl        (rsp_ctl),
    .rsp_payload    (rsp_payload),
    .rsp_credit     (rsp_credit),
    .r_valid        (r_valid),
    .r_ready        (r_ready),
    .r_id           (r_id),
    .r_axi_id       (r_axi_id),
    .r_data         (r_data),
    .r_resp         (r_resp),
    .r_last         (r_last),
    .b_valid        (b_valid),
    .b_ready        (b_ready),
    .b_id           (b_id),
    .b_axi_id       (b_axi_id),
    .b_resp         (b_resp)
  );

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  // Knobs, set by the scenario
  string test_name;
  int rd_rate;
  int wr_rate;
  int crit_pct;
  int decerr_permille;
  int multi_pct;
  int error_permille;
  int r_ready_pct;
  int b_ready_pct;
  int stall_permille;
  int stall_max;
  int flit_pct;
  int lat_min[Targets];
  int lat_max[Targets];
  int hold_max;
  int withdraw_pct;
  int fast_pct;
  int gap_pct;
  bit follow_fast;
  bit crit_after_fast_only;
  bit crit_fast;
  int fast_crit_grants;
  bit hold_all;
  bit hold_id[Ids];
  bit net_manual;
  bit log_handshakes;
  bit verbose;
  longint max_cycles;
  int random_reads;
  int random_writes;

  // Testbench state
  longint cycle;
  bit in_reset;
  bit first_after_reset;
  int resets_done;
  read_burst rd_pending[Ids][$];
  read_burst rd_inflight[Ids][$];
  read_burst rd_open[2];
  bit id_open[Ids];
  int rd_out[Ids];
  bit rd_out_crit[Ids];
  write_burst wr_pending[Ids][$];
  write_burst wr_inflight[Ids][$];
  int wr_out[Ids];
  bit wr_out_crit[Ids];
  read_burst rd_shown;
  int rd_hold_left;
  write_burst wr_shown;
  int wr_hold_left;
  response net_wait[$];
  response net_cur[NumVcs];
  int credits[NumVcs];
  logic [NumVcs-1:0] sent_vc;
  response flit_rsp;
  bit flit_valid;
  int flit_vc;
  response manual_pool[$];
  response manual_next;
  bit r_wait;
  bit r_shown_prev;
  bit r_taken_prev;
  longint r_shown_since;
  logic [LocalIdWidth-1:0] r_id_held;
  logic [FlitWidth-1:0] r_data_held;
  logic [1:0] r_resp_held;
  logic r_last_held;
  bit b_wait;
  bit b_shown_prev;
  bit b_taken_prev;
  longint b_shown_since;
  logic [LocalIdWidth-1:0] b_id_held;
  logic [1:0] b_resp_held;
  int r_stall_left;
  int b_stall_left;
  int r_starve;
  int b_starve;
  int quiet;
  handshake_t r_log[$];
  handshake_t b_log[$];
  longint r_holds;
  longint b_holds;
  longint ooo_packets;
  longint last_started_serial;
  longint credit_pulses;
  longint flits_sent;
  longint rd_withdrawn;
  bit fast_granted_prev;

  function automatic void fail(string text);
    $fatal(1, "%s: cycle %0d: %s", test_name, cycle, text);
  endfunction

  // Model messages carry the cycle they refer to
  function automatic void fail_model();
    $fatal(1, "%s: %s", test_name, rob_ref_message());
  endfunction

  function automatic int pick(int low, int high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic logic [PayloadWidth-1:0] random_payload();
    logic [PayloadWords*32-1:0] wide;
    for (int word = 0; word < PayloadWords; word++) wide[word*32+:32] = $urandom();
    return wide[PayloadWidth-1:0];
  endfunction

  // Defaults for the random runs
  function automatic void default_knobs();
    rd_rate = 120;
    wr_rate = 60;
    crit_pct = 30;
    decerr_permille = 50;
    multi_pct = 30;
    error_permille = 100;
    r_ready_pct = 75;
    b_ready_pct = 75;
    stall_permille = 4;
    stall_max = 60;
    flit_pct = 70;
    lat_min = '{2, 10, 30, 2};
    lat_max = '{20, 60, 120, 250};
    hold_max = 12;
    withdraw_pct = 5;
    fast_pct = 0;
    gap_pct = 0;
    follow_fast = 1'b0;
    crit_after_fast_only = 1'b0;
    crit_fast = 1'b0;
    fast_crit_grants = 0;
    hold_all = 1'b0;
    hold_id = '{default: 1'b0};
    net_manual = 1'b0;
    log_handshakes = 1'b0;
    max_cycles = 4000000;
  endfunction

  // Everything outstanding is lost on reset
  function automatic void clear_state();
    rob_ref_reset();
    for (int id = 0; id < Ids; id++) begin
      rd_pending[id].delete();
      rd_inflight[id].delete();
      wr_pending[id].delete();
      wr_inflight[id].delete();
      id_open[id] = 1'b0;
      rd_out[id] = 0;
      rd_out_crit[id] = 1'b0;
      wr_out[id] = 0;
      wr_out_crit[id] = 1'b0;
    end
    rd_open[0] = null;
    rd_open[1] = null;
    rd_shown = null;
    wr_shown = null;
    rd_hold_left = 0;
    wr_hold_left = 0;
    net_wait.delete();
    manual_pool.delete();
    manual_next = null;
    for (int vc = 0; vc < NumVcs; vc++) begin
      net_cur[vc] = null;
      credits[vc] = Depth;
    end
    sent_vc = '0;
    flit_rsp = null;
    flit_valid = 1'b0;
    r_wait = 1'b0;
    r_shown_prev = 1'b0;
    r_taken_prev = 1'b0;
    b_wait = 1'b0;
    b_shown_prev = 1'b0;
    b_taken_prev = 1'b0;
    r_starve = 0;
    b_starve = 0;
    quiet = 0;
  endfunction

  // Idle inputs with random payloads
  task automatic drive_idle_flit();
    gx_flit_ctl_t ctl;
    ctl = gx_flit_ctl_t'($urandom());
    ctl.valid = 1'b0;
    rsp_ctl <= ctl;
    rsp_payload <= random_payload();
  endtask

  // In reset every output is quiet and requests may be presented
  task automatic reset_cycle();
    if (rd_req_ready || wr_req_ready) fail("reservation ready while rst_n is low");
    if (r_valid || b_valid) fail("RVALID or BVALID while rst_n is low");
    if (rsp_credit != '0) fail("credit pulse while rst_n is low");
    if (!in_reset) clear_state();
    in_reset = 1'b1;
    rd_req_valid <= 1'($urandom());
    rd_req_id <= LocalIdWidth'($urandom());
    rd_req_crit <= 1'($urandom());
    rd_req_first <= 1'b1;
    rd_req_last <= 1'b1;
    rd_req_decerr <= 1'b0;
    rd_req_beats_m1 <= BeatsWidth'(pick(0, 15));
    rd_fast_try <= 1'b0;
    rd_fast_crit <= 1'($urandom());
    rd_fast_id <= LocalIdWidth'($urandom());
    rd_fast_last <= 1'($urandom());
    rd_fast_beats_m1 <= BeatsWidth'(pick(0, 15));
    rd_grant_possible <= 1'($urandom());
    fast_granted_prev = 1'b0;
    wr_req_valid <= 1'($urandom());
    wr_req_id <= LocalIdWidth'($urandom());
    wr_req_crit <= 1'($urandom());
    wr_req_decerr <= 1'($urandom());
    r_ready <= 1'($urandom());
    b_ready <= 1'($urandom());
    drive_idle_flit();
  endtask

  // Credit pulses follow each flit by one cycle
  task automatic check_credits();
    if (rsp_credit !== sent_vc)
      fail($sformatf("credit pulses %b, expected %b for the flit of the previous cycle", rsp_credit,
                     sent_vc));
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (rsp_credit[vc]) begin
        credits[vc]++;
        credit_pulses++;
      end
      if (credits[vc] > Depth) fail($sformatf("VC %0d holds more than %0d credits", vc, Depth));
    end
  endtask

  function automatic response new_response(int serial, bit write, int tag, int id, bit crit,
                                            int beats);
    response rsp = new();
    int target = pick(0, Targets - 1);
    rsp.serial = serial;
    rsp.write = write;
    rsp.tag = tag;
    rsp.id = id;
    rsp.crit = crit;
    rsp.beats = beats;
    rsp.ready = cycle + longint'(pick(lat_min[target], lat_max[target]));
    rsp.held = hold_all || hold_id[id];
    rsp.sent = 0;
    return rsp;
  endfunction

  function automatic void owe_response(response rsp);
    if (net_manual) manual_pool.push_back(rsp);
    else net_wait.push_back(rsp);
  endfunction

  task automatic read_granted(bit fast);
    read_burst burst = rd_shown;
    int index = burst.next;
    bit first = index == 0;
    bit last = index == burst.beats.size() - 1;
    int beats_m1 = burst.decerr ? burst.arlen : burst.beats[index] - 1;
    int serial;
    if (fast && burst.crit) fast_crit_grants++;
    if (fast)
      serial = rob_ref_rd_fast_grant(cycle, int'(rd_req_tag), burst.id, int'(burst.crit), int'(last),
                                     beats_m1);
    else
      serial = rob_ref_rd_grant(cycle, int'(rd_req_tag), burst.id, int'(burst.crit), int'(first),
                                int'(last), int'(burst.decerr), beats_m1);
    if (serial < 0) fail_model();
    burst.serials.push_back(serial);
    burst.grant_cycles.push_back(cycle);
    if (first) begin
      if (rd_pending[burst.id].size() == 0 || rd_pending[burst.id][0] != burst)
        fail("testbench: granted burst is not at the front of its ID");
      void'(rd_pending[burst.id].pop_front());
      rd_inflight[burst.id].push_back(burst);
      rd_out[burst.id]++;
      rd_out_crit[burst.id] = burst.crit;
    end
    if (first && !last) begin
      rd_open[burst.crit] = burst;
      id_open[burst.id] = 1'b1;
    end
    if (last && !first) begin
      rd_open[burst.crit] = null;
      id_open[burst.id] = 1'b0;
    end
    burst.next++;
    if (!burst.decerr)
      owe_response(new_response(serial, 1'b0, int'(rd_req_tag), burst.id, burst.crit,
                                burst.beats[index]));
    rd_shown = null;
    quiet = 0;
  endtask

  task automatic write_granted();
    write_burst burst = wr_shown;
    int serial;
    serial = rob_ref_wr_grant(cycle, int'(wr_req_tag), burst.id, int'(burst.crit),
                              int'(burst.decerr));
    if (serial < 0) fail_model();
    if (wr_pending[burst.id].size() == 0 || wr_pending[burst.id][0] != burst)
      fail("testbench: granted write is not at the front of its ID");
    void'(wr_pending[burst.id].pop_front());
    wr_inflight[burst.id].push_back(burst);
    wr_out[burst.id]++;
    wr_out_crit[burst.id] = burst.crit;
    burst.granted = 1'b1;
    burst.serial = serial;
    burst.grant_cycle = cycle;
    if (!burst.decerr) owe_response(new_response(serial, 1'b1, int'(wr_req_tag), burst.id, burst.crit, 0));
    wr_shown = null;
    quiet = 0;
  endtask

  // Reservations, checked against the model whether valid is high or not
  task automatic check_requests();
    int status;
    if (first_after_reset) begin
      if (rd_req_ready || wr_req_ready) fail("reservation ready in the first cycle after reset");
      return;
    end
    if (rd_shown != null) begin
      status = rob_ref_rd_check(cycle, int'(rd_req_ready), int'(rd_req_id), int'(rd_req_crit),
                                int'(rd_req_first), int'(rd_req_last), int'(rd_req_decerr),
                                int'(rd_req_beats_m1));
      if (status != 0) fail_model();
      if (rd_req_valid && rd_fast_valid) fail("testbench: both read ports driven");
      if (rd_req_valid && rd_req_ready) read_granted(1'b0);
      if (rd_fast_valid) read_granted(1'b1);
    end
    fast_granted_prev = rd_fast_valid;
    if (wr_shown != null) begin
      status = rob_ref_wr_check(cycle, int'(wr_req_ready), int'(wr_req_id), int'(wr_req_crit),
                                int'(wr_req_decerr));
      if (status != 0) fail_model();
      if (wr_req_valid && wr_req_ready) write_granted();
    end
  endtask

  // AXI R: stability while waiting, then every beat against the model
  task automatic check_r();
    int status;
    read_burst burst;
    if (r_wait) begin
      if (!r_valid) fail("RVALID dropped before RREADY");
      if (r_id !== r_id_held || r_data !== r_data_held || r_resp !== r_resp_held ||
          r_last !== r_last_held)
        fail("R payload changed while RVALID waited for RREADY");
      r_holds++;
    end
    if (r_valid && (!r_shown_prev || r_taken_prev)) r_shown_since = cycle;
    if (r_valid && r_axi_id !== r_id_table[r_id])
      fail($sformatf("R of local ID %0d carries AXI ID %0d, the table holds %0d", r_id, r_axi_id,
                     r_id_table[r_id]));
    if (r_valid && r_ready) begin
      for (int word = 0; word < DataWords; word++) rob_ref_r_word(word, r_data[word*32+:32]);
      status = rob_ref_r_beat(cycle, int'(r_id), int'(r_resp), int'(r_last));
      if (status != 0) fail_model();
      if (r_last) begin
        if (rd_inflight[r_id].size() == 0) fail("RLAST for an ID with no burst");
        burst = rd_inflight[r_id].pop_front();
        burst.done = 1'b1;
        rd_out[r_id]--;
      end
      if (log_handshakes) r_log.push_back('{int'(r_id), r_shown_since, cycle, r_last});
      r_starve = 0;
      quiet = 0;
    end
    r_wait = r_valid && !r_ready;
    r_shown_prev = r_valid;
    r_taken_prev = r_valid && r_ready;
    r_id_held = r_id;
    r_data_held = r_data;
    r_resp_held = r_resp;
    r_last_held = r_last;
  endtask

  task automatic check_b();
    int status;
    write_burst burst;
    if (b_wait) begin
      if (!b_valid) fail("BVALID dropped before BREADY");
      if (b_id !== b_id_held || b_resp !== b_resp_held)
        fail("B payload changed while BVALID waited for BREADY");
      b_holds++;
    end
    if (b_valid && (!b_shown_prev || b_taken_prev)) b_shown_since = cycle;
    if (b_valid && b_axi_id !== b_id_table[b_id])
      fail($sformatf("B of local ID %0d carries AXI ID %0d, the table holds %0d", b_id, b_axi_id,
                     b_id_table[b_id]));
    if (b_valid && b_ready) begin
      status = rob_ref_b(cycle, int'(b_id), int'(b_resp));
      if (status != 0) fail_model();
      if (wr_inflight[b_id].size() == 0) fail("B for an ID with no write");
      burst = wr_inflight[b_id].pop_front();
      burst.done = 1'b1;
      wr_out[b_id]--;
      if (log_handshakes) b_log.push_back('{int'(b_id), b_shown_since, cycle, 1'b1});
      b_starve = 0;
      quiet = 0;
    end
    b_wait = b_valid && !b_ready;
    b_shown_prev = b_valid;
    b_taken_prev = b_valid && b_ready;
    b_id_held = b_id;
    b_resp_held = b_resp;
  endtask

  // The flit on the ejection port in this cycle reaches the model
  task automatic record_flit();
    int status = 0;
    sent_vc = '0;
    if (flit_valid) begin
      if (flit_rsp.write) status = rob_ref_rsp_write(cycle, flit_rsp.serial);
      else if (flit_rsp.sent > 0) status = rob_ref_rsp_beat(cycle, flit_rsp.serial, flit_rsp.sent - 1);
      if (status != 0) fail_model();
      flit_rsp.flit_cycles.push_back(cycle);
      flit_rsp.sent++;
      sent_vc[flit_vc] = 1'b1;
      flits_sent++;
      quiet = 0;
    end
    flit_valid = 1'b0;
  endtask

  // Liveness: R and B must move once every owed response has arrived
  task automatic watch_progress();
    bit settled;
    if (cycle > max_cycles) fail($sformatf("watchdog: test ran past %0d cycles", max_cycles));
    settled = rob_ref_all_arrived() != 0;
    if (settled && rob_ref_reads_pending() > 0 && rd_open[0] == null &&
        rd_open[1] == null && r_ready && !r_valid) begin
      r_starve++;
      if (r_starve > StarveLimit)
        fail($sformatf("R idle for %0d cycles with RREADY high and every owed beat in the ROB",
                       StarveLimit));
    end else if (!settled || rob_ref_reads_pending() == 0) begin
      r_starve = 0;
    end
    if (settled && rob_ref_writes_pending() > 0 && b_ready && !b_valid) begin
      b_starve++;
      if (b_starve > StarveLimit)
        fail($sformatf("B idle for %0d cycles with BREADY high and every response in the ROB",
                       StarveLimit));
    end else if (!settled || rob_ref_writes_pending() == 0) begin
      b_starve = 0;
    end
    if (verbose && cycle % 10000 == 0) begin
      int pending_reads = 0;
      foreach (rd_pending[id]) pending_reads += rd_pending[id].size();
      $display("cycle %0d: read grants %0d, R beats %0d, B %0d, pending bursts %0d, open %0d %0d",
               cycle, rob_ref_stat(StatRdGrants), rob_ref_stat(StatRBeats),
               rob_ref_stat(StatBResponses), pending_reads, rd_open[0] != null,
               rd_open[1] != null);
    end
    quiet++;
    if (quiet > QuietLimit && !all_idle())
      fail($sformatf("no grant, flit or handshake for %0d cycles with work outstanding", QuietLimit));
  endtask

  function automatic bit read_eligible(read_burst burst);
    if (burst.cancel) return 1'b0;
    if (id_open[burst.id]) return 1'b0;
    if (burst.beats.size() > 1 && rd_open[burst.crit] != null) return 1'b0;
    if (rd_out[burst.id] > 0 && rd_out_crit[burst.id] != burst.crit) return 1'b0;
    if (crit_after_fast_only && burst.crit && !fast_granted_prev) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit fast_eligible(read_burst burst);
    return (!burst.crit || crit_fast) && !burst.decerr && burst.next == 0;
  endfunction

  // Any open burst may continue, and every ID's next burst may start
  task automatic drive_read_request();
    read_burst options[$];
    read_burst burst;
    int index;
    bit fast;
    if (rd_shown != null) begin
      rd_hold_left--;
      if (rd_shown.cancel && rd_shown.next == 0) begin
        for (int position = 0; position < rd_pending[rd_shown.id].size(); position++)
          if (rd_pending[rd_shown.id][position] == rd_shown) begin
            rd_pending[rd_shown.id].delete(position);
            break;
          end
        rd_shown = null;
      end else if (rd_hold_left <= 0) begin
        rd_shown = null;
        rd_withdrawn++;
      end
    end
    // Right after a fast grant a waiting critical burst may be offered first
    if (rd_shown == null && follow_fast && fast_granted_prev) begin
      for (int id = 0; id < Ids; id++)
        if (rd_shown == null && rd_pending[id].size() > 0 && rd_pending[id][0].crit &&
            read_eligible(rd_pending[id][0])) begin
          rd_shown = rd_pending[id][0];
          rd_hold_left = hold_max;
        end
    end
    // A cycle without a request lets rd_room rise without the margin for a grant
    if (rd_shown == null && !(follow_fast && fast_granted_prev) && $urandom_range(99) >= gap_pct)
    begin
      for (int cls = 0; cls < 2; cls++) if (rd_open[cls] != null) options.push_back(rd_open[cls]);
      for (int id = 0; id < Ids; id++)
        if (rd_pending[id].size() > 0 && read_eligible(rd_pending[id][0])) begin
          // A burst kept waiting too long holds back other new bursts
          if (rd_pending[id][0].presented > AgeLimit) begin
            while (options.size() > 0 && options[$].next == 0) void'(options.pop_back());
            options.push_back(rd_pending[id][0]);
            break;
          end
          options.push_back(rd_pending[id][0]);
        end
      if (options.size() > 0) begin
        rd_shown = options[pick(0, options.size() - 1)];
        rd_hold_left = pick(1, hold_max);
      end
    end
    rd_grant_possible <= rd_shown != null;
    if (rd_shown == null) begin
      rd_fast_try <= 1'b0;
      rd_fast_crit <= 1'($urandom());
      rd_fast_id <= LocalIdWidth'($urandom());
      rd_fast_last <= 1'($urandom());
      rd_fast_beats_m1 <= BeatsWidth'($urandom());
      rd_req_valid <= 1'b0;
      rd_req_id <= LocalIdWidth'($urandom());
      rd_req_crit <= 1'($urandom());
      rd_req_first <= 1'($urandom());
      rd_req_last <= 1'($urandom());
      rd_req_decerr <= 1'($urandom());
      rd_req_beats_m1 <= BeatsWidth'($urandom());
      return;
    end
    burst = rd_shown;
    index = burst.next;
    fast = fast_eligible(burst) && $urandom_range(99) < fast_pct;
    rd_fast_try <= fast;
    rd_fast_crit <= burst.crit;
    rd_fast_id <= LocalIdWidth'(burst.id);
    rd_fast_last <= burst.beats.size() == 1;
    rd_fast_beats_m1 <= BeatsWidth'(burst.decerr ? 0 : burst.beats[0] - 1);
    rd_req_valid <= !fast && $urandom_range(99) >= withdraw_pct;
    rd_req_id <= LocalIdWidth'(burst.id);
    rd_req_crit <= burst.crit;
    rd_req_first <= index == 0;
    rd_req_last <= index == burst.beats.size() - 1;
    rd_req_decerr <= burst.decerr;
    rd_req_beats_m1 <= BeatsWidth'(burst.decerr ? burst.arlen : burst.beats[index] - 1);
    burst.presented++;
  endtask

  task automatic drive_write_request();
    write_burst options[$];
    write_burst burst;
    if (wr_shown != null) begin
      wr_hold_left--;
      if (wr_shown.cancel) begin
        for (int position = 0; position < wr_pending[wr_shown.id].size(); position++)
          if (wr_pending[wr_shown.id][position] == wr_shown) begin
            wr_pending[wr_shown.id].delete(position);
            break;
          end
        wr_shown = null;
      end else if (wr_hold_left <= 0) begin
        wr_shown = null;
      end
    end
    if (wr_shown == null) begin
      for (int id = 0; id < Ids; id++) begin
        if (wr_pending[id].size() == 0) continue;
        burst = wr_pending[id][0];
        if (burst.cancel) continue;
        if (wr_out[id] > 0 && wr_out_crit[id] != burst.crit) continue;
        options.push_back(burst);
      end
      if (options.size() > 0) begin
        wr_shown = options[pick(0, options.size() - 1)];
        wr_hold_left = pick(1, hold_max);
      end
    end
    if (wr_shown == null) begin
      wr_req_valid <= 1'b0;
      wr_req_id <= LocalIdWidth'($urandom());
      wr_req_crit <= 1'($urandom());
      wr_req_decerr <= 1'($urandom());
      return;
    end
    wr_req_valid <= $urandom_range(99) >= withdraw_pct;
    wr_req_id <= LocalIdWidth'(wr_shown.id);
    wr_req_crit <= wr_shown.crit;
    wr_req_decerr <= wr_shown.decerr;
    wr_shown.presented++;
  endtask

  function automatic int response_vc(response rsp);
    return rsp.crit ? int'(VcRespCrit) : int'(VcRespBulk);
  endfunction

  // A new packet starts on a VC only with every credit back
  task automatic drive_flit();
    bit can_send[NumVcs];
    int ready_index[NumVcs][$];
    int choices[$];
    int vc;
    response rsp;
    gx_flit_ctl_t ctl;
    gx_head_t head;
    logic [PayloadWidth-1:0] payload;
    for (int index = 0; index < net_wait.size(); index++)
      if (!net_wait[index].held && net_wait[index].ready <= cycle)
        ready_index[response_vc(net_wait[index])].push_back(index);
    for (int lane = 0; lane < NumVcs; lane++) begin
      can_send[lane] = 1'b0;
      if (lane != int'(VcRespCrit) && lane != int'(VcRespBulk)) continue;
      if (net_manual) begin
        if (manual_next != null && response_vc(manual_next) == lane)
          can_send[lane] = net_cur[lane] == manual_next ? credits[lane] > 0 :
              net_cur[lane] == null && credits[lane] == Depth;
      end else if (net_cur[lane] != null) begin
        can_send[lane] = credits[lane] > 0;
      end else begin
        can_send[lane] = credits[lane] == Depth && ready_index[lane].size() > 0;
      end
      if (can_send[lane]) choices.push_back(lane);
    end
    if (choices.size() == 0 || (!net_manual && $urandom_range(99) >= flit_pct)) begin
      drive_idle_flit();
      return;
    end

    vc = choices[pick(0, choices.size() - 1)];
    if (net_cur[vc] == null) begin
      if (net_manual) begin
        net_cur[vc] = manual_next;
      end else begin
        int index = ready_index[vc][pick(0, ready_index[vc].size() - 1)];
        net_cur[vc] = net_wait[index];
        net_wait.delete(index);
        if (longint'(net_cur[vc].serial) < last_started_serial && !net_cur[vc].write) ooo_packets++;
        if (!net_cur[vc].write) last_started_serial = longint'(net_cur[vc].serial);
      end
    end
    manual_next = null;
    rsp = net_cur[vc];

    payload = random_payload();
    ctl.valid = 1'b1;
    ctl.vc = gx_vc_t'(vc);
    ctl.head = rsp.sent == 0;
    ctl.tail = rsp.write || rsp.sent == rsp.beats;
    if (rsp.sent == 0) begin
      head = gx_head_t'(payload[HeadWidth-1:0]);
      head.msg = rsp.write ? MsgWriteResp : MsgReadResp;
      head.tag = TagWidth'(rsp.tag);
      head.beats_m1 = rsp.write ? 4'd0 : 4'(rsp.beats - 1);
      head.local_id = LocalIdWidth'(rsp.id);
      head.crit = rsp.crit;
      head.resp = rsp.write ? 2'(rob_ref_bresp(rsp.serial)) : RespOkay;
      head.port = PortLocal;
      payload[HeadWidth-1:0] = head;
    end else begin
      for (int word = 0; word < DataWords; word++)
        payload[word*32+:32] = rob_ref_data_word(rsp.serial, rsp.sent - 1, word);
      payload[FlitWidth+:2] = 2'(rob_ref_data_resp(rsp.serial, rsp.sent - 1));
    end
    rsp_ctl <= ctl;
    rsp_payload <= payload;
    credits[vc]--;
    flit_rsp = rsp;
    flit_valid = 1'b1;
    flit_vc = vc;
    if (ctl.tail) net_cur[vc] = null;
  endtask

  task automatic drive_ready();
    if (r_stall_left > 0) begin
      r_stall_left--;
      r_ready <= 1'b0;
    end else begin
      if (chance(stall_permille)) r_stall_left = pick(1, stall_max);
      r_ready <= $urandom_range(99) < r_ready_pct;
    end
    if (b_stall_left > 0) begin
      b_stall_left--;
      b_ready <= 1'b0;
    end else begin
      if (chance(stall_permille)) b_stall_left = pick(1, stall_max);
      b_ready <= $urandom_range(99) < b_ready_pct;
    end
  endtask

  // One clock edge of the whole testbench
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycle();
    end else begin
      if (in_reset) begin
        in_reset = 1'b0;
        first_after_reset = 1'b1;
      end
      check_credits();
      check_requests();
      check_r();
      check_b();
      record_flit();
      first_after_reset = 1'b0;
      watch_progress();
      drive_read_request();
      drive_write_request();
      drive_flit();
      drive_ready();
    end
    cycle++;
  end

  // Scenario helpers, acting between clock edges
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic read_burst add_read(int id, bit crit, int sizes[$]);
    read_burst burst = new();
    burst.id = id;
    burst.crit = crit;
    burst.decerr = 1'b0;
    burst.beats = sizes;
    burst.arlen = 0;
    foreach (sizes[index]) burst.arlen += sizes[index];
    burst.arlen--;
    rd_pending[id].push_back(burst);
    return burst;
  endfunction

  function automatic read_burst add_decerr_read(int id, bit crit, int arlen);
    read_burst burst = new();
    burst.id = id;
    burst.crit = crit;
    burst.decerr = 1'b1;
    burst.arlen = arlen;
    burst.beats = {arlen + 1};
    rd_pending[id].push_back(burst);
    return burst;
  endfunction

  function automatic write_burst add_write(int id, bit crit, bit decerr);
    write_burst burst = new();
    burst.id = id;
    burst.crit = crit;
    burst.decerr = decerr;
    wr_pending[id].push_back(burst);
    return burst;
  endfunction

  // Packet split of a random burst
  function automatic void random_split(output int sizes[$]);
    int count;
    sizes = {};
    if ($urandom_range(99) < multi_pct) begin
      count = pick(2, 6);
      for (int index = 0; index < count; index++) begin
        if (index == 0 || index == count - 1 || $urandom_range(9) < 3) sizes.push_back(pick(1, 16));
        else sizes.push_back(16);
      end
    end else begin
      case ($urandom_range(5))
        0: sizes.push_back(1);
        1: sizes.push_back(4);
        2: sizes.push_back(8);
        3: sizes.push_back(16);
        default: sizes.push_back(pick(1, 16));
      endcase
    end
  endfunction

  // New bursts keep an ID's class while it has traffic of that class
  function automatic bit pick_class(int id, bit write);
    int busy = write ? wr_out[id] + wr_pending[id].size() : rd_out[id] + rd_pending[id].size();
    bit current;
    if (write) current = wr_pending[id].size() > 0 ? wr_pending[id][$].crit : wr_out_crit[id];
    else current = rd_pending[id].size() > 0 ? rd_pending[id][$].crit : rd_out_crit[id];
    if (busy > 0 && $urandom_range(9) != 0) return current;
    return $urandom_range(99) < crit_pct;
  endfunction

  function automatic void random_read(int id);
    int sizes[$];
    bit crit = pick_class(id, 1'b0);
    if (chance(decerr_permille)) begin
      case ($urandom_range(9))
        0: void'(add_decerr_read(id, crit, pick(0, 1023)));
        1, 2, 3, 4: void'(add_decerr_read(id, crit, pick(0, 255)));
        default: void'(add_decerr_read(id, crit, pick(0, 15)));
      endcase
    end else begin
      random_split(sizes);
      void'(add_read(id, crit, sizes));
    end
  endfunction

  function automatic void random_write(int id);
    void'(add_write(id, pick_class(id, 1'b1), chance(decerr_permille)));
  endfunction

  // Random traffic until the given numbers of bursts have been made
  task automatic make_traffic(int reads, int writes, int ids_low = 0, int ids_high = Ids - 1);
    int made_reads = 0;
    int made_writes = 0;
    int id;
    while (made_reads < reads || made_writes < writes) begin
      @(negedge clk);
      if (!rst_n) continue;
      if (made_reads < reads && chance(rd_rate)) begin
        id = pick(ids_low, ids_high);
        if (rd_pending[id].size() < 3) begin
          random_read(id);
          made_reads++;
        end
      end
      if (made_writes < writes && chance(wr_rate)) begin
        id = pick(ids_low, ids_high);
        if (wr_pending[id].size() < 3) begin
          random_write(id);
          made_writes++;
        end
      end
    end
  endtask

  function automatic bit all_idle();
    for (int id = 0; id < Ids; id++)
      if (rd_pending[id].size() > 0 || wr_pending[id].size() > 0) return 1'b0;
    if (rd_open[0] != null || rd_open[1] != null) return 1'b0;
    if (net_wait.size() > 0 || manual_pool.size() > 0) return 1'b0;
    if (net_cur[VcRespCrit] != null || net_cur[VcRespBulk] != null) return 1'b0;
    return rob_ref_reads_pending() == 0 && rob_ref_writes_pending() == 0;
  endfunction

  function automatic void release_responses();
    hold_all = 1'b0;
    hold_id = '{default: 1'b0};
    foreach (net_wait[index]) net_wait[index].held = 1'b0;
  endfunction

  function automatic void release_serial(int serial, bit write);
    foreach (net_wait[index])
      if (net_wait[index].serial == serial && net_wait[index].write == write)
        net_wait[index].held = 1'b0;
  endfunction

  task automatic drain(int limit);
    longint start = cycle;
    release_responses();
    while (!all_idle()) begin
      @(negedge clk);
      if (cycle - start > longint'(limit)) fail($sformatf("traffic did not drain within %0d cycles", limit));
    end
  endtask

  task automatic wait_read_granted(read_burst burst, int limit, string what);
    longint start = cycle;
    while (burst.next < burst.beats.size()) begin
      @(negedge clk);
      if (cycle - start > longint'(limit)) fail($sformatf("%s not granted within %0d cycles", what, limit));
    end
  endtask

  task automatic wait_read_done(read_burst burst, int limit, string what);
    longint start = cycle;
    while (!burst.done) begin
      @(negedge clk);
      if (cycle - start > longint'(limit)) fail($sformatf("%s not returned within %0d cycles", what, limit));
    end
  endtask

  task automatic wait_write_granted(write_burst burst, int limit, string what);
    longint start = cycle;
    while (!burst.granted) begin
      @(negedge clk);
      if (cycle - start > longint'(limit)) fail($sformatf("%s not granted within %0d cycles", what, limit));
    end
  endtask

  // A request the model says must wait is shown for a while, then withdrawn
  task automatic expect_read_refused(read_burst burst, string what);
    int verdict;
    int shown;
    verdict = rob_ref_rd_probe(burst.id, int'(burst.crit), int'(burst.next == 0),
                               int'(burst.next == burst.beats.size() - 1), int'(burst.decerr),
                               burst.decerr ? burst.arlen : burst.beats[burst.next] - 1);
    if (verdict != VerdictRefuse)
      fail($sformatf("%s: the model gives verdict %0d, the scenario needs a refusal", what, verdict));
    shown = burst.presented;
    while (burst.presented < shown + 24) begin
      @(negedge clk);
      if (burst.next > 0) fail($sformatf("%s was granted", what));
    end
  endtask

  task automatic cancel_read(read_burst burst);
    burst.cancel = 1'b1;
    wait_cycles(2);
    if (burst.next > 0) fail("a withdrawn read request was granted");
  endtask

  task automatic expect_read_verdict(int id, bit crit, bit first, bit last, bit decerr,
                                     int beats_m1, int expected, string what);
    int verdict = rob_ref_rd_probe(id, int'(crit), int'(first), int'(last), int'(decerr), beats_m1);
    if (verdict != expected)
      fail($sformatf("%s: the model gives verdict %0d, the scenario expects %0d", what, verdict,
                     expected));
  endtask

  function automatic int free_slots();
    int counts[4];
    rob_ref_counts(counts[0], counts[1], counts[2], counts[3]);
    return counts[0];
  endfunction

  function automatic int free_tags();
    int counts[4];
    rob_ref_counts(counts[0], counts[1], counts[2], counts[3]);
    return counts[2];
  endfunction

  function automatic bit counts_exact();
    int slots_lo, slots_hi, tags_lo, tags_hi;
    rob_ref_counts(slots_lo, slots_hi, tags_lo, tags_hi);
    return slots_lo == slots_hi && tags_lo == tags_hi;
  endfunction

  // Asserted at a random point of a cycle, released just after an edge
  task automatic pulse_reset(int length);
    @(posedge clk);
    #(pick(1, 2 * HalfPeriod - 1));
    rst_n = 1'b0;
    rsp_ctl.valid = 1'b0;
    resets_done++;
    repeat (length) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Scenarios
  task automatic run_random(int reads, int writes);
    fork
      make_traffic(reads, writes);
      begin
        // Phases of light and heavy backpressure
        while (1) begin
          r_ready_pct = pick(20, 100);
          b_ready_pct = pick(20, 100);
          flit_pct = pick(30, 100);
          wait_cycles(pick(500, 3000));
        end
      end
    join_any
    disable fork;
    r_ready_pct = 80;
    b_ready_pct = 80;
    drain(100000);
  endtask

  // A checked request in the cycle after a fast grant sees the fast grant
  // counted and is granted at once, then random traffic uses both ports
  task automatic run_fast();
    read_burst bulk;
    read_burst crit;
    fast_pct = 100;
    follow_fast = 1'b1;
    crit_after_fast_only = 1'b1;
    withdraw_pct = 0;
    hold_max = 50;
    for (int round = 0; round < 20; round++) begin
      drain(20000);
      wait_cycles(2);
      bulk = add_read(1, 1'b0, '{pick(1, 16)});
      crit = add_read(2, 1'b1, '{pick(1, 16)});
      wait_read_granted(bulk, 200, "bulk read on the fast port");
      wait_read_granted(crit, 200, "critical read after the fast grant");
      if (crit.grant_cycles[0] != bulk.grant_cycles[0] + 1)
        fail($sformatf("critical read granted %0d cycles after the fast grant, expected 1",
                       crit.grant_cycles[0] - bulk.grant_cycles[0]));
    end
    if (rob_ref_stat(StatFastGrants) < 20 || rob_ref_stat(StatAfterFastChecks) < 20)
      fail("too few fast grants, or too few requests checked right after one");

    // Critical first packets on the fast port, alone and as the first of two,
    // each followed by a bulk read that must find the critical grant counted.
    // Gaps between requests let rd_room rise in the small build.
    crit_after_fast_only = 1'b0;
    crit_fast = 1'b1;
    gap_pct = 30;
    for (int round = 0; round < 20; round++) begin
      int granted_before;
      drain(20000);
      wait_cycles(2);
      granted_before = fast_crit_grants;
      if (round % 2 == 0) crit = add_read(2, 1'b1, '{pick(1, 16)});
      else crit = add_read(2, 1'b1, '{16, pick(1, 16)});
      while (rd_shown != crit && crit.next == 0) @(negedge clk);
      bulk = add_read(1, 1'b0, '{16});
      wait_read_granted(crit, 2000, "critical read on the fast port");
      wait_read_granted(bulk, 2000, "bulk read after a critical fast grant");
      if (fast_crit_grants != granted_before + 1)
        fail("a critical first packet on an idle reorder buffer was not granted on the fast port");
    end
    if (fast_crit_grants < 10) fail($sformatf("only %0d critical fast grants", fast_crit_grants));
    fast_pct = 40;
    gap_pct = 20;
    withdraw_pct = 5;
    hold_max = 12;
    run_random(3000, 1000);
  endtask

  // Several targets of very different latency answer out of order
  task automatic run_ooo();
    lat_min = '{2, 20, 80, 150};
    lat_max = '{6, 40, 120, 400};
    r_ready_pct = 95;
    b_ready_pct = 95;
    flit_pct = 90;
    rd_rate = 250;
    wr_rate = 120;
    decerr_permille = 20;
    make_traffic(1500, 600);
    drain(100000);
    if (ooo_packets < 200)
      fail($sformatf("only %0d response packets started out of grant order", ooo_packets));
  endtask

  // Held packets of a few beats spread over IDs, so that later entries of
  // those IDs stay behind them
  task automatic fill_slots(bit crit, int first_id, int id_count, int target, int size,
                            string what);
    read_burst burst;
    int id = first_id;
    int beats;
    while (free_slots() > target) begin
      beats = free_slots() - target > size ? size : free_slots() - target;
      burst = add_read(id, crit, '{beats});
      wait_read_granted(burst, 50, what);
      id = id + 1 == first_id + id_count ? first_id : id + 1;
    end
  endtask

  task automatic fill_tags(bit crit, int first_id, int id_count, int target, string what);
    read_burst burst;
    int id = first_id;
    while (free_tags() > target) begin
      burst = add_decerr_read(id, crit, pick(0, 3));
      wait_read_granted(burst, 50, what);
      id = id + 1 == first_id + id_count ? first_id : id + 1;
    end
  endtask

  function automatic bit only_held_waiting();
    foreach (net_wait[index]) if (!net_wait[index].held) return 1'b0;
    return net_cur[VcRespCrit] == null && net_cur[VcRespBulk] == null;
  endfunction

  // Every slot reserved, every tag taken, then draining
  task automatic run_full();
    read_burst probe;
    write_burst write;
    int bulk_ids;
    int id;

    r_ready_pct = 100;
    hold_all = 1'b1;

    // Bulk fills all but the critical share, critical the rest
    bulk_ids = (Slots - SlotShare) / 4 < 8 ? (Slots - SlotShare) / 4 : 8;
    fill_slots(1'b0, 0, 8, SlotShare, 4, "bulk fill packet");
    if (free_slots() != SlotShare) fail("bulk fill did not stop at the critical share");
    probe = add_read(8, 1'b0, '{1});
    expect_read_refused(probe, "bulk packet into the critical share");
    cancel_read(probe);
    fill_slots(1'b1, 8, 4, 0, 4, "critical fill packet");
    if (free_slots() != 0) fail("critical fill did not use every slot");
    probe = add_read(8, 1'b1, '{1});
    expect_read_refused(probe, "critical packet into a full ROB");
    cancel_read(probe);

    // Every read tag, with DECERR entries queued behind the held packets
    fill_tags(1'b0, 0, bulk_ids, ReadTagShare, "bulk DECERR entry");
    probe = add_decerr_read(0, 1'b0, 0);
    expect_read_refused(probe, "bulk DECERR entry into the critical tags");
    cancel_read(probe);
    fill_tags(1'b1, 8, 4, 0, "critical DECERR entry");
    probe = add_decerr_read(8, 1'b1, 0);
    expect_read_refused(probe, "critical DECERR entry with no tag free");
    cancel_read(probe);
    if (!counts_exact()) fail("full ROB counts are not exact");

    // Every write tag
    id = 0;
    while (rob_ref_wr_probe(0) == VerdictGrant) begin
      write = add_write(id, 1'b0, 1'b0);
      wait_write_granted(write, 50, "bulk write tag");
      id = (id + 1) % 8;
    end
    while (rob_ref_wr_probe(1) == VerdictGrant) begin
      write = add_write(8 + id % 8, 1'b1, 1'b0);
      wait_write_granted(write, 50, "critical write tag");
      id++;
    end
    write = add_write(9, 1'b1, 1'b0);
    wait_cycles(30);
    if (write.granted) fail("write tag granted with none free");
    write.cancel = 1'b1;
    wait_cycles(2);

    // Data arrives into the full ROB while R is stalled, then drains
    r_ready_pct = 0;
    release_responses();
    while (rob_ref_all_arrived() == 0) wait_cycles(1);
    wait_cycles(50);
    r_ready_pct = 100;
    drain(20000);

    // Random traffic that keeps the ROB near full
    rd_rate = 400;
    wr_rate = 150;
    lat_min = '{2, 2, 5, 10};
    lat_max = '{5, 10, 20, 40};
    fork
      make_traffic(1500, 500);
      begin
        while (1) begin
          r_ready_pct = pick(5, 60);
          wait_cycles(pick(200, 800));
        end
      end
    join_any
    disable fork;
    r_ready_pct = 80;
    drain(50000);
  endtask

  // A split burst with a short first packet, issued into a nearly full ROB
  task automatic run_r6();
    read_burst burst;
    read_burst blocker;
    int other;

    // As in the specification: other IDs' bulk data first, then the burst
    other = Slots - SlotShare - FloorSlots > 0 ? Slots - SlotShare - FloorSlots : Slots - SlotShare;
    r_ready_pct = 0;
    fill_slots(1'b0, 1, 7, Slots - other, 4, "filler packet");
    while (rob_ref_all_arrived() == 0) wait_cycles(1);
    wait_cycles(20);
    burst = add_read(0, 1'b0, '{4, 16, 16, 16, 12});
    if (free_slots() - SlotShare < FloorSlots) begin
      wait_cycles(30);
      if (burst.next != 0) fail("bulk burst granted into the critical share");
    end
    r_ready_pct = 100;
    wait_read_granted(burst, 5000, "bulk WRAP16 burst");
    wait_read_done(burst, 5000, "bulk WRAP16 burst");
    drain(5000);

    // The second packet waits while the first packet's beats are still owed
    hold_all = 1'b1;
    fill_slots(1'b0, 1, 7, SlotShare + FloorSlots, 4, "held filler packet");
    burst = add_read(0, 1'b0, '{4, 16, 16, 16, 12});
    while (burst.next == 0) wait_cycles(1);
    wait_cycles(20);
    expect_read_verdict(0, 1'b0, 1'b0, 1'b0, 1'b0, 15, VerdictRefuse,
                        "second packet before the first packet's beats left");
    if (burst.next != 1) fail("second packet granted before its floor was free");
    hold_all = 1'b0;
    release_serial(burst.serials[0], 1'b0);
    wait_read_done(burst, 5000, "bulk WRAP16 burst with a late first packet");
    drain(5000);

    // Other IDs' data stuck behind withheld packets must not stop the burst
    hold_id[1] = 1'b1;
    blocker = add_read(1, 1'b0, '{1});
    wait_read_granted(blocker, 100, "blocking packet");
    hold_id[1] = 1'b0;
    fill_slots(1'b0, 1, 1, SlotShare, 16, "bulk filler behind the blocker");
    if (free_slots() > FloorSlots) begin
      hold_id[3] = 1'b1;
      blocker = add_read(3, 1'b1, '{1});
      wait_read_granted(blocker, 100, "critical blocking packet");
      hold_id[3] = 1'b0;
      fill_slots(1'b1, 3, 1, FloorSlots, 16, "critical filler behind the blocker");
    end
    while (!only_held_waiting()) wait_cycles(1);
    wait_cycles(50);
    burst = add_read(2, 1'b1, '{4, 16, 16, 16, 12});
    wait_read_done(burst, 5000, "critical WRAP16 burst beside stuck data");
    drain(5000);

    // The same shape mixed into random traffic
    fork
      make_traffic(600, 200, 1, Ids - 1);
      begin
        for (int round = 0; round < 30; round++) begin
          burst = add_read(0, round % 3 == 0, '{4, 16, 16, 16, 12});
          wait_read_done(burst, 20000, "WRAP16 burst in random traffic");
        end
      end
    join
    drain(50000);
  endtask

  // DECERR entries among an ID's ordinary traffic
  task automatic run_decerr();
    lat_min = '{30, 30, 60, 60};
    lat_max = '{60, 60, 200, 200};
    r_ready_pct = 90;

    void'(add_read(3, 1'b0, '{4}));
    void'(add_decerr_read(3, 1'b0, 7));
    void'(add_read(3, 1'b0, '{3, 16, 5}));
    void'(add_decerr_read(3, 1'b0, 0));
    void'(add_decerr_read(3, 1'b0, 255));
    void'(add_decerr_read(3, 1'b0, 1023));
    void'(add_read(3, 1'b0, '{1}));
    void'(add_decerr_read(3, 1'b0, 15));
    void'(add_write(3, 1'b0, 1'b0));
    void'(add_write(3, 1'b0, 1'b1));
    void'(add_write(3, 1'b0, 1'b0));
    void'(add_write(3, 1'b0, 1'b1));
    void'(add_decerr_read(5, 1'b1, 3));
    void'(add_read(5, 1'b1, '{2}));
    void'(add_decerr_read(5, 1'b1, 1));
    void'(add_write(5, 1'b1, 1'b1));
    void'(add_write(5, 1'b1, 1'b1));
    drain(20000);

    lat_min = '{2, 10, 40, 2};
    lat_max = '{20, 60, 150, 300};
    decerr_permille = 300;
    run_random(1500, 700);
    if (rob_ref_stat(StatRDecerrBeats) < 1000) fail("too few DECERR beats returned");
  endtask

  task automatic run_beat_err();
    error_permille = 600;
    rob_ref_set_errors(error_permille);
    run_random(1500, 700);
    if (rob_ref_stat(StatRErrorBeats) < 500) fail("too few error beats returned");
    if (rob_ref_stat(StatBErrors) < 100) fail("too few error write responses returned");
  endtask

  // Bulk never takes the critical share of slots or tags
  task automatic run_crit_reserve();
    read_burst burst;
    read_burst probe;
    write_burst write;
    int bulk_ids;
    int size;
    int id;

    hold_all = 1'b1;
    r_ready_pct = 100;

    // Bulk slots up to the share, on IDs 0 to 11
    bulk_ids = (Slots - SlotShare) / 4 < 12 ? (Slots - SlotShare) / 4 : 12;
    fill_slots(1'b0, 0, 12, SlotShare, 4, "bulk packet");
    probe = add_read(0, 1'b0, '{1});
    expect_read_refused(probe, "bulk packet of one beat into the critical share");
    cancel_read(probe);
    probe = add_read(1, 1'b0, '{1, 1});
    expect_read_refused(probe, "bulk split burst into the critical share");
    cancel_read(probe);

    // A need of zero slots is always met
    burst = add_decerr_read(1, 1'b0, 3);
    wait_read_granted(burst, 50, "bulk DECERR entry with no bulk slot free");

    // Bulk tags up to the share
    fill_tags(1'b0, 0, bulk_ids, ReadTagShare, "bulk DECERR entry");
    probe = add_decerr_read(0, 1'b0, 0);
    expect_read_refused(probe, "bulk DECERR entry into the critical tags");
    cancel_read(probe);
    if (!counts_exact()) fail("counts are not exact after the bulk fill");

    // Critical takes both shares, on IDs 12 to 15
    size = SlotShare / ReadTagShare;
    id = 12;
    for (int count = 0; count < ReadTagShare - 1; count++) begin
      burst = add_read(id, 1'b1, '{size});
      wait_read_granted(burst, 50, "critical packet");
      id = id == 15 ? 12 : id + 1;
    end
    if (free_slots() != size || free_tags() != 1) fail("critical share not as planned");
    probe = add_read(13, 1'b1, '{size + 1});
    expect_read_refused(probe, "critical packet one beat larger than the free slots");
    cancel_read(probe);
    burst = add_read(13, 1'b1, '{size});
    wait_read_granted(burst, 50, "critical packet taking the last slots");
    probe = add_decerr_read(14, 1'b1, 0);
    expect_read_refused(probe, "critical DECERR entry with no tag free");
    cancel_read(probe);

    // Write tags: bulk stops at the share, critical goes on
    id = 0;
    while (rob_ref_wr_probe(0) == VerdictGrant) begin
      write = add_write(id, 1'b0, 1'b0);
      wait_write_granted(write, 50, "bulk write tag");
      id = (id + 1) % 12;
    end
    write = add_write(5, 1'b0, 1'b0);
    wait_cycles(30);
    if (write.granted) fail("bulk write tag granted into the critical share");
    write.cancel = 1'b1;
    wait_cycles(2);
    for (int count = 0; count < WriteTagShare; count++) begin
      write = add_write(12 + count % 4, 1'b1, 1'b0);
      wait_write_granted(write, 50, "critical write tag");
    end
    drain(20000);

    // Then bulk pressure against a critical trickle
    crit_pct = 10;
    multi_pct = 50;
    run_random(1000, 400);
  endtask

  task automatic run_reset();
    fork
      make_traffic(2500, 1000);
      begin
        while (1) begin
          wait_cycles(pick(1000, 4000));
          pulse_reset(pick(1, 8));
        end
      end
    join_any
    disable fork;
    if (resets_done < 3) fail("too few resets in traffic");
    drain(100000);
  endtask

  // Latency figures and ordering choices of the R and B channels
  task automatic send_flits(response rsp, int count);
    int waited;
    for (int index = 0; index < count; index++) begin
      manual_next = rsp;
      waited = 0;
      do begin
        @(negedge clk);
        if (++waited > 20) fail("directed flit could not be sent");
      end while (manual_next != null);
    end
  endtask

  function automatic response take_manual(int id);
    foreach (manual_pool[index])
      if (manual_pool[index].id == id) begin
        response rsp = manual_pool[index];
        manual_pool.delete(index);
        return rsp;
      end
    return null;
  endfunction

  task automatic run_latency();
    int b_order_ids[5] = '{9, 13, 14, 10, 11};
    int b_order_expected[5] = '{9, 13, 14, 11, 10};
    read_burst burst;
    read_burst bulk;
    read_burst crit;
    write_burst write;
    response rsp;
    response second;
    longint data_cycle;
    int start;

    net_manual = 1'b1;
    log_handshakes = 1'b1;
    r_ready_pct = 100;
    b_ready_pct = 100;
    stall_permille = 0;
    r_stall_left = 0;
    b_stall_left = 0;
    withdraw_pct = 0;

    // First data flit of a burst in cycle t gives RVALID in t + 6
    burst = add_read(0, 1'b0, '{4});
    wait_read_granted(burst, 50, "latency packet");
    wait_cycles(5);
    rsp = take_manual(0);
    start = r_log.size();
    send_flits(rsp, 5);
    wait_read_done(burst, 100, "latency packet");
    data_cycle = rsp.flit_cycles[1];
    for (int beat = 0; beat < 4; beat++)
      if (r_log[start+beat].shown != data_cycle + 6 + longint'(beat))
        fail($sformatf("beat %0d shown in cycle %0d, expected %0d", beat, r_log[start+beat].shown,
                       data_cycle + 6 + longint'(beat)));

    // Beats of a burst already on R give RVALID four cycles after arrival
    burst = add_read(1, 1'b1, '{4});
    wait_read_granted(burst, 50, "gapped packet");
    rsp = take_manual(1);
    start = r_log.size();
    send_flits(rsp, 2);
    wait_cycles(10);
    send_flits(rsp, 1);
    wait_cycles(7);
    send_flits(rsp, 2);
    wait_read_done(burst, 100, "gapped packet");
    if (r_log[start].shown != rsp.flit_cycles[1] + 6) fail("gapped packet: first beat late");
    if (r_log[start+1].shown != rsp.flit_cycles[2] + 4)
      fail($sformatf("beat arriving in cycle %0d shown in cycle %0d, expected %0d",
                     rsp.flit_cycles[2], r_log[start+1].shown, rsp.flit_cycles[2] + 4));
    if (r_log[start+2].shown != rsp.flit_cycles[3] + 4)
      fail($sformatf("beat arriving in cycle %0d shown in cycle %0d, expected %0d",
                     rsp.flit_cycles[3], r_log[start+2].shown, rsp.flit_cycles[3] + 4));
    if (r_log[start+3].shown != r_log[start+2].shown + 1) fail("gapped packet: last beat not streamed");

    // Two full packets of one burst stream without a gap
    r_ready_pct = 0;
    burst = add_read(2, 1'b1, '{16, 16});
    wait_read_granted(burst, 100, "streaming burst");
    rsp = take_manual(2);
    second = take_manual(2);
    send_flits(rsp, 17);
    send_flits(second, 17);
    wait_cycles(20);
    start = r_log.size();
    r_ready_pct = 100;
    wait_read_done(burst, 200, "streaming burst");
    for (int beat = 1; beat < 32; beat++)
      if (r_log[start+beat].taken != r_log[start+beat-1].taken + 1)
        fail($sformatf("streaming burst: gap before beat %0d", beat));

    // Write response flit in cycle t gives BVALID in t + 4
    write = add_write(4, 1'b0, 1'b0);
    wait_write_granted(write, 50, "latency write");
    wait_cycles(3);
    rsp = take_manual(4);
    start = b_log.size();
    send_flits(rsp, 1);
    wait_cycles(10);
    if (b_log.size() != start + 1) fail("latency write: no B");
    if (b_log[start].shown != rsp.flit_cycles[0] + 4)
      fail($sformatf("BVALID in cycle %0d for a response flit in cycle %0d, expected %0d",
                     b_log[start].shown, rsp.flit_cycles[0], rsp.flit_cycles[0] + 4));

    // DECERR write granted in cycle t gives BVALID in t + 3
    write = add_write(5, 1'b1, 1'b1);
    start = b_log.size();
    wait_write_granted(write, 50, "DECERR write");
    wait_cycles(10);
    if (b_log.size() != start + 1) fail("DECERR write: no B");
    if (b_log[start].shown != write.grant_cycle + 3)
      fail($sformatf("BVALID in cycle %0d for a DECERR write granted in cycle %0d, expected %0d",
                     b_log[start].shown, write.grant_cycle, write.grant_cycle + 3));

    // A critical burst starts before a bulk one that was ready first
    burst = add_decerr_read(6, 1'b0, 255);
    wait_read_granted(burst, 50, "long DECERR entry");
    bulk = add_read(7, 1'b0, '{2});
    wait_read_granted(bulk, 50, "bulk packet behind the DECERR entry");
    rsp = take_manual(7);
    send_flits(rsp, 3);
    wait_cycles(5);
    crit = add_read(8, 1'b1, '{2});
    wait_read_granted(crit, 50, "critical packet behind the DECERR entry");
    rsp = take_manual(8);
    send_flits(rsp, 3);
    start = r_log.size();
    wait_read_done(bulk, 500, "bulk packet behind the DECERR entry");
    wait_read_done(crit, 500, "critical packet behind the DECERR entry");
    for (int index = start; index < r_log.size(); index++)
      if (r_log[index].id != 6) begin
        if (r_log[index].id != 8) fail("bulk burst started before a ready critical one");
        break;
      end

    // With BREADY low the output queue fills with two responses and the select
    // register with a third. Of the two that are done behind them, the
    // critical one is picked first once BREADY rises.
    b_ready_pct = 0;
    foreach (b_order_ids[index]) begin
      write = add_write(b_order_ids[index], b_order_ids[index] == 11, 1'b0);
      wait_write_granted(write, 50, "B order write");
      rsp = take_manual(b_order_ids[index]);
      send_flits(rsp, 1);
      wait_cycles(6);
    end
    start = b_log.size();
    b_ready_pct = 100;
    wait_cycles(20);
    if (b_log.size() != start + 5) fail("B did not return five responses");
    for (int index = 0; index < 5 && index + start < b_log.size(); index++)
      if (b_log[start+index].id != b_order_expected[index])
        fail($sformatf("B response %0d of ID %0d, expected ID %0d", index, b_log[start+index].id,
                       b_order_expected[index]));

    net_manual = 1'b0;
    log_handshakes = 1'b0;
    drain(5000);
  endtask

  // Low READY rates keep VALID waiting
  task automatic run_axi();
    stall_permille = 20;
    stall_max = 100;
    fork
      make_traffic(1000, 600);
      begin
        while (1) begin
          r_ready_pct = pick(5, 40);
          b_ready_pct = pick(5, 40);
          wait_cycles(pick(300, 1000));
        end
      end
    join_any
    disable fork;
    r_ready_pct = 80;
    b_ready_pct = 80;
    drain(100000);
    if (r_holds < 1000 || b_holds < 300) fail("too few VALID cycles waited for READY");
  endtask

  function automatic void report();
    $display("%s: %0d cycles, %0d resets (%0d grant checks cut short by them)", test_name, cycle,
             resets_done, rob_ref_grant_checks_dropped());
    $display("  read grants %0d (%0d later packets of open bursts), write grants %0d",
             rob_ref_stat(StatRdGrants), rob_ref_stat(StatRdFloorGrants), rob_ref_stat(StatWrGrants));
    $display("  read verdicts: must grant %0d, must refuse %0d (seen refused %0d), either %0d",
             rob_ref_stat(StatRdMustGrant), rob_ref_stat(StatRdMustRefuse),
             rob_ref_stat(StatRdRefusedExact), rob_ref_stat(StatRdEither));
    $display("  read grants checked against the next R beats %0d, %0d of them needing queued beats",
             rob_ref_stat(StatGrantChecks), rob_ref_stat(StatGrantChecksQueued));
    $display("  write refusals checked %0d, fewest free slots %0d and read tags %0d after a grant",
             rob_ref_stat(StatWrRefused), rob_ref_stat(StatMinFreeSlots),
             rob_ref_stat(StatMinFreeTags));
    $display("  R beats %0d in %0d bursts (%0d error, %0d DECERR), B %0d (%0d error)",
             rob_ref_stat(StatRBeats), rob_ref_stat(StatRBursts), rob_ref_stat(StatRErrorBeats),
             rob_ref_stat(StatRDecerrBeats), rob_ref_stat(StatBResponses), rob_ref_stat(StatBErrors));
    $display("  flits %0d, credits %0d, out-of-order packets %0d, R waits %0d, B waits %0d",
             flits_sent, credit_pulses, ooo_packets, r_holds, b_holds);
    $display("  read requests withdrawn before a grant %0d, bulk burst starts checked %0d",
             rd_withdrawn, rob_ref_stat(StatPriorityChecks));
    $display("  fast grants %0d, read requests checked in the cycle after one %0d",
             rob_ref_stat(StatFastGrants), rob_ref_stat(StatAfterFastChecks));
  endfunction

  initial begin
    cycle = 0;
    in_reset = 1'b0;
    first_after_reset = 1'b0;
    resets_done = 0;
    r_stall_left = 0;
    b_stall_left = 0;
    r_holds = 0;
    b_holds = 0;
    ooo_packets = 0;
    last_started_serial = 0;
    credit_pulses = 0;
    flits_sent = 0;
    rd_withdrawn = 0;
    r_shown_since = 0;
    b_shown_since = 0;
    default_knobs();
    clear_state();

    // The random start value of rst_n may already be low, so make an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    rd_req_valid = 1'b0;
    rd_fast_try = 1'b0;
    rd_grant_possible = 1'b0;
    fast_granted_prev = 1'b0;
    wr_req_valid = 1'b0;
    r_ready = 1'b0;
    b_ready = 1'b0;
    rsp_ctl = '0;
    rsp_payload = '0;
    // Distinct AXI IDs per local ID, drawn once per run
    for (int id = 0; id < Ids; id++) begin
      r_id_table[id] = Cfg.AxiIdWidth'($urandom());
      b_id_table[id] = Cfg.AxiIdWidth'($urandom());
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    verbose = $test$plusargs("verbose");
    rob_ref_init(Slots, Cfg.ReadTags, Cfg.WriteTags, SlotShare, ReadTagShare, WriteTagShare,
                 FloorSlots, DataWords, OutputQueue, int'($urandom()));
    rob_ref_set_errors(error_permille);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    if (!$value$plusargs("reads=%d", random_reads)) random_reads = 4000;
    if (!$value$plusargs("writes=%d", random_writes)) random_writes = 2000;
    case (test_name)
      "random": begin
        fast_pct = 30;
        gap_pct = 15;
        follow_fast = 1'b1;
        crit_fast = 1'b1;
        run_random(random_reads, random_writes);
      end
      "fast": run_fast();
      "ooo": run_ooo();
      "full": run_full();
      "r6": run_r6();
      "decerr": run_decerr();
      "beat_err": run_beat_err();
      "crit_reserve": run_crit_reserve();
      "reset": run_reset();
      "latency": run_latency();
      "axi": run_axi();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    wait_cycles(10);
    if (!all_idle()) fail("traffic left over at the end");
    if (rob_ref_finish() != 0) fail_model();
    if (rob_ref_stat(StatRBeats) == 0 || rob_ref_stat(StatBResponses) == 0)
      fail("no R beat or no B response was checked");
    report();
    $display("TEST PASSED");
    $finish;
  end

endmodule

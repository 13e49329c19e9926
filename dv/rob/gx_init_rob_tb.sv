// Initiator and reorder buffer together, against the reorder buffer's reference model
module gx_init_rob_tb;
  import gx_pkg::*;
  import gx_axi_pkg::*;

  localparam gx_cfg_t Cfg = GxCfgSmall;
  localparam int FlitWidth = Cfg.FlitWidth;
  localparam int PayloadWidth = gx_payload_width(Cfg);
  localparam int DataWords = FlitWidth / 32;
  localparam int Depth = Cfg.VcDepth;
  localparam int SlotShare = (Cfg.RobSlots / 4 > 16) ? Cfg.RobSlots / 4 : 16;
  localparam int FloorSlots = 16;
  localparam int OutputQueue = 3;
  localparam int HalfPeriod = 5;
  localparam int QuietLimit = 4000;
  localparam int MaxCycles = 40000;

  // Regulator at a quarter flit a cycle with the smallest bucket (18 flits), so a
  // 16-beat critical piece is paid every 72 cycles once the bucket is empty
  localparam logic [3:0] QosThresh = 4'd8;
  localparam logic [10:0] QosRate = 11'd256;
  localparam logic [9:0] QosDepth = 10'd18;

  // Latency of the network and target, per packet
  localparam int QuickLatency = 4;
  localparam int SlowLatency = 200;

  `include "gx_rob_ref_dpi.svh"

  // One read response packet owed to the reorder buffer
  typedef struct {
    int serial;
    int tag;
    int id;
    bit crit;
    int beats;
    longint ready;
  } response_t;

  // One AR of the scenario
  typedef struct {
    int id;
    logic [AddrWidth-1:0] addr;
    int len;
    bit crit;
  } read_t;

  logic                                                    clk;
  logic                                                    rst_n;
  gx_axi_req128_t                                          axi_req;
  gx_axi_rsp128_t                                          axi_rsp;
  logic                                                    ep_hold;
  gx_region_t     [Cfg.NumRegions-1:0]                     regions;
  logic           [TimestampWidth-1:0]                     timestamp;
  logic                                                    rd_req_valid;
  logic                                                    rd_req_ready;
  logic           [  LocalIdWidth-1:0]                     rd_req_id;
  logic                                                    rd_req_crit;
  logic                                                    rd_req_first;
  logic                                                    rd_req_last;
  logic                                                    rd_req_decerr;
  logic           [               9:0]                     rd_req_beats_m1;
  logic           [      TagWidth-1:0]                     rd_req_tag;
  logic                                                    rd_room;
  logic                                                    rd_fast_valid;
  logic                                                    rd_fast_crit;
  logic           [  LocalIdWidth-1:0]                     rd_fast_id;
  logic                                                    rd_fast_last;
  logic           [               9:0]                     rd_fast_beats_m1;
  logic                                                    rd_grant_possible;
  logic                                                    wr_req_valid;
  logic                                                    wr_req_ready;
  logic           [  LocalIdWidth-1:0]                     wr_req_id;
  logic                                                    wr_req_crit;
  logic                                                    wr_req_decerr;
  logic           [      TagWidth-1:0]                     wr_req_tag;
  logic                                                    r_valid;
  logic                                                    r_ready;
  logic           [    Cfg.NumIds-1:0][Cfg.AxiIdWidth-1:0] r_id_table;
  logic           [    Cfg.NumIds-1:0][Cfg.AxiIdWidth-1:0] b_id_table;
  logic           [  LocalIdWidth-1:0]                     r_id;
  logic           [Cfg.AxiIdWidth-1:0]                     r_axi_id;
  logic           [     FlitWidth-1:0]                     r_data;
  logic           [               1:0]                     r_resp;
  logic                                                    r_last;
  logic                                                    b_valid;
  logic                                                    b_ready;
  logic           [  LocalIdWidth-1:0]                     b_id;
  logic           [Cfg.AxiIdWidth-1:0]                     b_axi_id;
  logic           [               1:0]                     b_resp;
  logic           [               1:0]                     inj_valid;
  gx_flit_ctl_t   [               1:0]                     inj_ctl;
  logic           [               1:0][  PayloadWidth-1:0] inj_payload;
  logic           [               1:0]                     inj_ready;
  gx_err_t                                                 err;
  gx_flit_ctl_t                                            rsp_ctl;
  logic           [  PayloadWidth-1:0]                     rsp_payload;
  logic           [        NumVcs-1:0]                     rsp_credit;

  gx_initiator #(
    .Cfg      (Cfg),
    .MyX      (0),
    .MyY      (0),
    .axi_req_t(gx_axi_req128_t),
    .axi_rsp_t(gx_axi_rsp128_t)
  ) u_initiator (
    .clk              (clk),
    .rst_n            (rst_n),
    .axi_req          (axi_req),
    .axi_rsp          (axi_rsp),
    .ep_in_reset      (1'b0),
    .ep_hold          (ep_hold),
    .regions          (regions),
    .qos_thresh       (QosThresh),
    .qos_rate         (QosRate),
    .qos_depth        (QosDepth),
    .timestamp        (timestamp),
    .rd_req_valid     (rd_req_valid),
    .rd_req_ready     (rd_req_ready),
    .rd_req_id        (rd_req_id),
    .rd_req_crit      (rd_req_crit),
    .rd_req_first     (rd_req_first),
    .rd_req_last      (rd_req_last),
    .rd_req_decerr    (rd_req_decerr),
    .rd_req_beats_m1  (rd_req_beats_m1),
    .rd_req_tag       (rd_req_tag),
    .rd_room          (rd_room),
    .rd_fast_valid    (rd_fast_valid),
    .rd_fast_crit     (rd_fast_crit),
    .rd_fast_id       (rd_fast_id),
    .rd_fast_last     (rd_fast_last),
    .rd_fast_beats_m1 (rd_fast_beats_m1),
    .rd_grant_possible(rd_grant_possible),
    .wr_req_valid     (wr_req_valid),
    .wr_req_ready     (wr_req_ready),
    .wr_req_id        (wr_req_id),
    .wr_req_crit      (wr_req_crit),
    .wr_req_decerr    (wr_req_decerr),
    .wr_req_tag       (wr_req_tag),
    .r_id_table       (r_id_table),
    .b_id_table       (b_id_table),
    .r_valid          (r_valid),
    .r_ready          (r_ready),
    .r_id             (r_id),
    .r_axi_id         (r_axi_id),
    .r_data           (r_data),
    .r_resp           (r_resp),
    .r_last           (r_last),
    .b_valid          (b_valid),
    .b_ready          (b_ready),
    .b_id             (b_id),
    .b_axi_id         (b_axi_id),
    .b_resp           (b_resp),
    .inj_valid        (inj_valid),
    .inj_ctl          (inj_ctl),
    .inj_payload      (inj_payload),
    .inj_ready        (inj_ready),
    .err              (err)
  );

  gx_rob #(
    .Cfg(Cfg)
  ) u_rob (
    .clk              (clk),
    .rst_n            (rst_n),
    .rd_req_valid     (rd_req_valid),
    .rd_req_ready     (rd_req_ready),
    .rd_req_id        (rd_req_id),
    .rd_req_crit      (rd_req_crit),
    .rd_req_first     (rd_req_first),
    .rd_req_last      (rd_req_last),
    .rd_req_decerr    (rd_req_decerr),
    .rd_req_beats_m1  (rd_req_beats_m1),
    .rd_req_tag       (rd_req_tag),
    .rd_room          (rd_room),
    .rd_fast_valid    (rd_fast_valid),
    .rd_fast_crit     (rd_fast_crit),
    .rd_fast_id       (rd_fast_id),
    .rd_fast_last     (rd_fast_last),
    .rd_fast_beats_m1 (rd_fast_beats_m1),
    .rd_grant_possible(rd_grant_possible),
    .wr_req_valid     (wr_req_valid),
    .wr_req_ready     (wr_req_ready),
    .wr_req_id        (wr_req_id),
    .wr_req_crit      (wr_req_crit),
    .wr_req_decerr    (wr_req_decerr),
    .wr_req_tag       (wr_req_tag),
    .r_id_table       (r_id_table),
    .b_id_table       (b_id_table),
    .rsp_ctl          (rsp_ctl),
    .rsp_payload      (rsp_payload),
    .rsp_credit       (rsp_credit),
    .r_valid          (r_valid),
    .r_ready          (r_ready),
    .r_id             (r_id),
    .r_axi_id         (r_axi_id),
    .r_data           (r_data),
    .r_resp           (r_resp),
    .r_last           (r_last),
    .b_valid          (b_valid),
    .b_ready          (b_ready),
    .b_id             (b_id),
    .b_axi_id         (b_axi_id),
    .b_resp           (b_resp)
  );

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  string     test_name;
  longint    cycle;
  int        quiet;
  int        tag_serial    [1 << TagWidth];
  response_t owed          [            $];
  response_t current;
  bit        current_valid;
  int        current_sent;
  int        credits       [       NumVcs];
  bit        flit_valid;
  int        flit_serial;
  int        flit_beat;
  int        replies;
  read_t     ar_queue      [            $];
  int        beats_seen    [int];
  int        bursts_done   [int];
  int        bursts_order  [            $];
  bit        crit_refused;
  int        bulk_passed;
  longint    crit_refusals;

  function automatic void fail(string text);
    $fatal(1, "%s: cycle %0d: %s", test_name, cycle, text);
  endfunction

  function automatic void fail_model();
    $fatal(1, "%s: %s", test_name, rob_ref_message());
  endfunction

  // Reservations against the model's verdict, and every grant into the model
  task automatic check_reservations();
    int serial;
    if (rd_req_valid) begin
      if (rob_ref_rd_check(
          cycle,
          int'(rd_req_ready),
          int'(rd_req_id),
          int'(rd_req_crit),
          int'(rd_req_first),
          int'(rd_req_last),
          int'(rd_req_decerr),
          int'(rd_req_beats_m1)
        ) != 0)
        fail_model();
      if (rd_req_crit && !rd_req_first && !rd_req_ready) begin
        crit_refused = 1'b1;
        crit_refusals++;
      end
      if (rd_req_ready) begin
        serial = rob_ref_rd_grant(
          cycle,
          int'(rd_req_tag),
          int'(rd_req_id),
          int'(rd_req_crit),
          int'(rd_req_first),
          int'(rd_req_last),
          int'(rd_req_decerr),
          int'(rd_req_beats_m1)
        );
        if (serial < 0) fail_model();
        tag_serial[rd_req_tag] = serial;
        if (rd_req_crit && !rd_req_first) crit_refused = 1'b0;
        if (!rd_req_crit && !rd_req_first && crit_refused) bulk_passed++;
      end
    end
    if (rd_fast_valid) begin
      serial = rob_ref_rd_fast_grant(
        cycle,
        int'(rd_req_tag),
        int'(rd_fast_id),
        int'(rd_fast_crit),
        int'(rd_fast_last),
        int'(rd_fast_beats_m1)
      );
      if (serial < 0) fail_model();
      tag_serial[rd_req_tag] = serial;
    end
    if (wr_req_valid) fail("write tag requested with no AW offered");
  endtask

  // Read request heads from the critical and bulk streams, answered after a delay.
  // The first packet is answered at once, every later one slowly.
  task automatic take_heads();
    gx_head_t  head;
    response_t rsp;
    for (int lane = 0; lane < 2; lane++) begin
      if (!inj_valid[lane]) continue;
      if (!inj_ctl[lane].head || !inj_ctl[lane].tail) fail("read request of more than one flit");
      head = gx_head_t'(inj_payload[lane][HeadWidth-1:0]);
      if (head.msg != MsgReadReq) fail("request stream carried a packet that is not a read");
      if (head.crit != (lane == 0)) fail("read head on the stream of the other class");
      rsp.serial = tag_serial[head.tag];
      rsp.tag = int'(head.tag);
      rsp.id = int'(head.local_id);
      rsp.crit = head.crit;
      rsp.beats = int'(head.beats_m1) + 1;
      rsp.ready = cycle + (replies == 0 ? QuickLatency : SlowLatency);
      owed.push_back(rsp);
      replies++;
      quiet = 0;
    end
  endtask

  task automatic record_flit();
    if (flit_valid && flit_beat >= 0) begin
      if (rob_ref_rsp_beat(cycle, flit_serial, flit_beat) != 0) fail_model();
    end
    flit_valid = 1'b0;
  endtask

  // Response packets one at a time, in the order their requests left
  task automatic drive_flit();
    gx_flit_ctl_t ctl;
    gx_head_t head;
    logic [PayloadWidth-1:0] payload;
    int vc;
    for (int lane = 0; lane < NumVcs; lane++) if (rsp_credit[lane]) credits[lane]++;
    ctl = '0;
    payload = '0;
    if (!current_valid && owed.size() > 0 && owed[0].ready <= cycle) begin
      current = owed.pop_front();
      current_valid = 1'b1;
      current_sent = 0;
    end
    if (current_valid) begin
      vc = current.crit ? int'(VcRespCrit) : int'(VcRespBulk);
      if (current_sent == 0 ? credits[vc] == Depth : credits[vc] > 0) begin
        ctl.valid = 1'b1;
        ctl.vc = gx_vc_t'(vc);
        ctl.head = current_sent == 0;
        ctl.tail = current_sent == current.beats;
        if (current_sent == 0) begin
          head = '0;
          head.msg = MsgReadResp;
          head.tag = TagWidth'(current.tag);
          head.beats_m1 = 4'(current.beats - 1);
          head.local_id = LocalIdWidth'(current.id);
          head.crit = current.crit;
          head.port = PortLocal;
          payload[HeadWidth-1:0] = head;
        end else begin
          for (int word = 0; word < DataWords; word++)
          payload[word*32+:32] = rob_ref_data_word(current.serial, current_sent - 1, word);
          payload[FlitWidth+:2] = 2'(rob_ref_data_resp(current.serial, current_sent - 1));
        end
        credits[vc]--;
        flit_valid  = 1'b1;
        flit_serial = current.serial;
        flit_beat   = current_sent - 1;
        current_sent++;
        if (ctl.tail) current_valid = 1'b0;
      end
    end
    rsp_ctl <= ctl;
    rsp_payload <= payload;
  endtask

  // R against the model at the reorder buffer, and the AXI side of each beat
  task automatic check_r();
    int axi_id;
    if (!(r_valid && r_ready)) return;
    for (int word = 0; word < DataWords; word++) rob_ref_r_word(word, r_data[word*32+:32]);
    if (rob_ref_r_beat(cycle, int'(r_id), int'(r_resp), int'(r_last)) != 0) fail_model();
    if (!axi_rsp.r_valid || axi_rsp.r.data !== r_data || axi_rsp.r.last !== r_last)
      fail("AXI R differs from the reorder buffer's R");
    axi_id = int'(axi_rsp.r.id);
    if (!beats_seen.exists(axi_id)) beats_seen[axi_id] = 0;
    beats_seen[axi_id]++;
    if (r_last) begin
      bursts_order.push_back(axi_id);
      if (!bursts_done.exists(axi_id)) bursts_done[axi_id] = 0;
      bursts_done[axi_id]++;
    end
    quiet = 0;
  endtask

  // AR channel, one request at a time from the queue
  task automatic drive_ar();
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      void'(ar_queue.pop_front());
      quiet = 0;
    end
    if (ar_queue.size() > 0) begin
      axi_req.ar_valid <= 1'b1;
      axi_req.ar.id <= IdWidth'(ar_queue[0].id);
      axi_req.ar.addr <= ar_queue[0].addr;
      axi_req.ar.len <= 8'(ar_queue[0].len);
      axi_req.ar.size <= 3'd4;
      axi_req.ar.burst <= 2'b01;
      axi_req.ar.qos <= ar_queue[0].crit ? 4'd15 : 4'd0;
    end else begin
      axi_req.ar_valid <= 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_reservations();
      check_r();
      record_flit();
      take_heads();
      drive_flit();
      drive_ar();
      quiet++;
      if (quiet > QuietLimit)
        fail($sformatf(
             "no progress for %0d cycles, %0d reads pending", quiet, rob_ref_reads_pending()));
      if (cycle > MaxCycles) fail("cycle limit reached");
    end
    timestamp <= timestamp + 1'b1;
    cycle++;
  end

  function automatic read_t make_read(int id, int page, int len, bit crit);
    read_t read;
    read.id   = id;
    read.addr = AddrWidth'(page) << 12;
    read.len  = len;
    read.crit = crit;
    return read;
  endfunction

  function automatic int count_of(int map[int], int key);
    return map.exists(key) ? map[key] : 0;
  endfunction

  task automatic wait_done(int id, int bursts, string what);
    while (count_of(bursts_done, id) < bursts) @(posedge clk);
    $display("%s done at cycle %0d", what, cycle);
  endtask

  // A 64-beat critical read and a 64-beat bulk read, four packets each, at one
  // port. The bulk burst's first packet is granted while the critical one waits
  // for tokens, so both bursts hold their 16-slot floor and no slot is free. The
  // critical burst's second packet is paid long before the bulk data comes back,
  // and R takes the bulk burst first. From then on only the bulk burst's later
  // packets can be granted, each once the one before has left on R.
  task automatic run_split_pair();
    ar_queue.push_back(make_read(3, 'h100, 15, 1'b1));
    wait_done(3, 1, "critical read that empties the bucket");
    ar_queue.push_back(make_read(1, 'h101, 63, 1'b1));
    ar_queue.push_back(make_read(2, 'h102, 63, 1'b0));
    wait_done(2, 1, "bulk read");
    wait_done(1, 1, "critical read");

    if (count_of(
        beats_seen, 3
      ) != 16 || count_of(
        beats_seen, 1
      ) != 64 || count_of(
        beats_seen, 2
      ) != 64)
      fail($sformatf(
           "R beats per ID %0d, %0d and %0d, expected 16, 64 and 64",
           count_of(
             beats_seen, 3
           ),
           count_of(
             beats_seen, 1
           ),
           count_of(
             beats_seen, 2
           )
           ));
    if (bursts_order.size() != 3 || bursts_order[1] != 2 || bursts_order[2] != 1)
      fail("the bulk burst, which R started first, did not complete before the critical one");
    if (bulk_passed == 0)
      fail("no bulk packet was granted while a later critical packet waited, scenario not reached");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "split_pair";
    rst_n = 1'b0;
    cycle = 0;
    quiet = 0;
    timestamp = '0;
    axi_req = '0;
    axi_req.r_ready = 1'b1;
    axi_req.b_ready = 1'b1;
    regions = '0;
    regions[0] = '{
      enable: 1'b1,
      target: NodeWidth'(1),
      base: PageWidth'('h100),
      limit: PageWidth'('h1ff)
    };
    inj_ready = 2'b11;
    rsp_ctl = '0;
    rsp_payload = '0;
    owed.delete();
    current_valid = 1'b0;
    flit_valid = 1'b0;
    replies = 0;
    crit_refused = 1'b0;
    bulk_passed = 0;
    crit_refusals = 0;
    for (int vc = 0; vc < NumVcs; vc++) credits[vc] = Depth;
    rob_ref_init(Cfg.RobSlots, Cfg.ReadTags, Cfg.WriteTags, SlotShare, Cfg.ReadTags / 8,
                 Cfg.WriteTags / 8, FloorSlots, DataWords, OutputQueue, int'($urandom()));
    rob_ref_set_errors(0);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (10) @(posedge clk);

    case (test_name)
      "split_pair": run_split_pair();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    repeat (20) @(posedge clk);
    if (rob_ref_reads_pending() != 0) fail("reads left over at the end");
    if (rob_ref_finish() != 0) fail_model();
    $display(
      "%s: %0d packets answered, %0d refusals of a later critical packet, %0d bulk packets granted past one",
      test_name, replies, crit_refusals, bulk_passed);
    $display("TEST PASSED");
    $finish;
  end

endmodule

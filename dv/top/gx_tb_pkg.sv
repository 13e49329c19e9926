// Shared state of the gx_noc testbench: model imports, stimulus and knobs
package gx_tb_pkg;
  import gx_pkg::*;
  import gx_axi_pkg::*;

  localparam int MaxNodes = 16;
  localparam int RespOkay = 0;
  localparam int RespExokay = 1;
  localparam int RespSlverr = 2;
  localparam int RespDecerr = 3;
  localparam int BurstFixed = 0;
  localparam int BurstIncr = 1;
  localparam int BurstWrap = 2;

  // Reference model
  import "DPI-C" function void gx_model_init(input int x, input int y, input int flit_bits,
                                             input int regions, input int share, input int same);
  import "DPI-C" function void gx_model_set_port(input int node, input int init_bits,
                                                 input int tgt_bits, input int init_is_async,
                                                 input int tgt_is_async);
  import "DPI-C" function void gx_model_set_periods(input longint mesh_ps, input int node,
                                                    input longint init_ps, input longint tgt_ps);
  import "DPI-C" function string gx_model_message();
  import "DPI-C" function int gx_model_errors();
  import "DPI-C" function longint gx_model_stat(input int which);
  import "DPI-C" function int gx_model_hops(input int source, input int target);
  import "DPI-C" function int gx_model_apb_write(input int addr, input int data, input int strb);
  import "DPI-C" function int gx_model_apb_read(input int addr, output int data, output int mask);
  import "DPI-C" function int gx_model_irq();
  import "DPI-C" function int gx_model_decode(input longint addr);
  import "DPI-C" function void gx_model_stray(input int node, input int write);
  import "DPI-C" function int gx_model_req(input int node, input int write, input int id,
                                           input longint addr, input int len, input int size,
                                           input int burst, input int lock, input int cache,
                                           input int prot, input int qos, input longint at_ps);
  import "DPI-C" function int gx_model_txn_done(input int handle);
  import "DPI-C" function void gx_model_must_match(input int read, input int write);
  import "DPI-C" function int gx_model_wbeat(input int node, input bit [511:0] data,
                                             input bit [63:0] strb, input int last,
                                             input longint at_ps);
  import "DPI-C" function int gx_model_rbeat(input int node, input int id,
                                             input bit [511:0] data, input int resp,
                                             input int last);
  import "DPI-C" function int gx_model_bresp(input int node, input int id, input int resp);
  import "DPI-C" function int gx_model_tgt_req(input int node, input int write, input int id,
                                               input longint addr, input int len, input int size,
                                               input int burst, input int lock, input int cache,
                                               input int prot, input int qos, input longint at_ps);
  import "DPI-C" function int gx_model_tgt_wbeat(input int handle, input bit [511:0] data,
                                                 input bit [63:0] strb, input int last);
  import "DPI-C" function int gx_model_tgt_commit(input int handle, input int resp);
  import "DPI-C" function int gx_model_tgt_bresp(input int handle, input int resp,
                                                 input longint at_ps);
  import "DPI-C" function int gx_model_tgt_serve(input int handle);
  import "DPI-C" function void gx_model_tgt_rdata(input int handle, input int beat,
                                                  output bit [511:0] data);
  import "DPI-C" function longint gx_model_tgt_beat_addr(input int handle, input int beat);
  import "DPI-C" function int gx_model_tgt_rbeat(input int handle, input int beat, input int resp,
                                                 input int last, input longint at_ps);
  import "DPI-C" function void gx_model_tgt_reset(input int node, input longint at_ps);
  import "DPI-C" function void gx_model_tgt_release(input int node, input longint at_ps);
  // Without a reset time the model drops no request or W beat for being taken just before it
  import "DPI-C" function void gx_model_init_reset(input int node, input longint at_ps = -1);
  import "DPI-C" function void gx_model_mesh_reset(input int asserted, input longint at_ps);
  import "DPI-C" function void gx_model_check_id_limit(input int on);
  import "DPI-C" function int gx_model_presented(input int handle);
  import "DPI-C" function int gx_model_tgt_wbeats_seen(input int handle, output int total);
  import "DPI-C" function int gx_model_ids_out(input int node, input int write);
  import "DPI-C" function int gx_model_tgt_ids(input int node, input int write, input int crit);
  import "DPI-C" function int gx_model_outstanding(input int node);
  import "DPI-C" function int gx_model_owed(input int node);
  import "DPI-C" function int gx_model_final_check();
  import "DPI-C" function void gx_model_dump(input int node, input int limit);
  import "DPI-C" function void gx_model_collect();

  // Model statistics, in the order of the model's enumeration
  typedef enum int {
    StatReads,
    StatWrites,
    StatUnmapped,
    StatPieces,
    StatWbeats,
    StatRbeats,
    StatBresps,
    StatTgtPieces,
    StatTgtWbeats,
    StatTgtRbeats,
    StatTgtBresps,
    StatMadeUp,
    StatResetHit,
    StatDropped,
    StatOrphaned,
    StatMeshHit,
    StatExokayReads,
    StatExokayWrites,
    StatExokayWithError,
    StatClassChanged
  } gx_stat_e;

  // One manager transaction
  typedef struct {
    bit         write;
    logic [7:0] id;
    longint     addr;
    int         len;
    int         size;
    int         burst;
    bit         lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    int         strobe_mode;  // 0 full, 1 random, 2 sparse
    int         tag;          // test's name for it, or -1
    int         match_tag;    // a read returns this write's data, or -1
  } gx_txn_t;

  // Failure and progress
  longint mesh_cycle;
  longint progress_cycle;
  bit     quiet;
  int     mesh_resets;  // mesh resets so far, to tell rules of normal operation from reset recovery

  function automatic void fail(string text);
    $display("ERROR %0t ps (mesh cycle %0d): %s", $time, mesh_cycle, text);
    $fatal(1, "gx_noc test failed");
  endfunction

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  // Rules of port timing are reported each time and fail the test at its end, so that one run
  // shows every one of them; data, order and ID checks stop the test at once
  int     late_failures;
  string  late_kinds[string];

  function automatic void late_fail(string kind, string text);
    late_failures++;
    if (!late_kinds.exists(kind)) late_kinds[kind] = text;
    if (late_failures <= 20) $display("ERROR %0t ps (mesh cycle %0d): %s", $time, mesh_cycle, text);
  endfunction

  function automatic void model_check(int result, string where);
    if (result < 0) fail($sformatf("%s: %s", where, gx_model_message()));
  endfunction

  // Stimulus queues and bookkeeping per node
  gx_txn_t read_queue[MaxNodes][$];
  gx_txn_t write_queue[MaxNodes][$];
  int      random_reads[MaxNodes];
  int      random_writes[MaxNodes];
  int      reads_done[MaxNodes];
  int      writes_done[MaxNodes];
  int      handle_of_tag[int];
  event    kick[MaxNodes];
  bit      manager_idle[MaxNodes];
  bit      subordinate_idle[MaxNodes];

  // Zero-load timestamps in each port's own clock cycles
  longint  ar_handshake_cycle[MaxNodes];
  longint  ar_present_cycle[MaxNodes];
  int      ar_present_count[MaxNodes];

  // Manager knobs
  int max_reads_out;
  int max_writes_out;
  int request_gap_pct;
  int w_gap_pct;
  int w_lead_pct;
  int w_lead_max;
  int rready_pct;
  int bready_pct;
  bit rready_hold[MaxNodes];
  bit bready_hold[MaxNodes];
  bit w_hold[MaxNodes];         // no W beat is offered
  bit aw_back_to_back;          // the next AW follows a handshake in the next cycle
  longint ar_accept_cycles[MaxNodes][$];  // port cycle of every AR and AW handshake
  longint aw_accept_cycles[MaxNodes][$];
  int id_pool;
  int wide_id_pct;
  int unmapped_pct;
  int hot_pct;
  int fixed_pct;
  int wrap_pct;
  int long_pct;
  int narrow_pct;
  int unaligned_pct;
  int lock_pct;
  int strobe_full_pct;
  int strobe_sparse_pct;
  int qos_high_pct;
  logic [7:0] id_map[MaxNodes][256];

  // Subordinate knobs
  int ar_ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int r_gap_pct;
  int latency_min;
  int latency_max;
  int interleave_pct;
  int error_pct;
  int exokay_pct;
  int error_low[MaxNodes];
  int error_high[MaxNodes];
  int force_resp[MaxNodes];
  bit ready_hold[MaxNodes];
  bit ar_ready_hold[MaxNodes];  // ARREADY alone held low
  bit response_hold[MaxNodes];  // no new R or B is started
  real rready_drain[MaxNodes];  // R crossing drain per port cycle where RREADY may drop, else -1
  int  rready_lag[MaxNodes];    // port cycles before the mesh side sees an R beat
  int stray_b[MaxNodes];
  int stray_r[MaxNodes];
  // Stray responses sent back to back with random IDs, each logged when taken, so only for a port
  // with nothing outstanding
  int stray_b_count[MaxNodes];
  int stray_r_count[MaxNodes];
  bit stray_flood;              // READY may drop under the stray responses
  int fill_gap_limit;           // WVALID low cycles allowed in a burst cut by a mesh reset, -1 any

  // Subordinate limits that the latency bound assumes, -1 where a node has none
  int ready_limit[MaxNodes];
  int read_time_limit[MaxNodes];
  int write_time_limit[MaxNodes];
  bit crit_first;
  longint crit_wlast_cycle[MaxNodes][$];  // mesh cycle of each critical WLAST handshake

  // Port resets that fall at a rising edge of the port clock. A test arms a port before the edge
  // at which its reset falls, and the BFM there reports no handshake of that edge to the model
  // and counts it instead.
  bit      cut_init[MaxNodes];
  bit      cut_tgt[MaxNodes];
  bit      reset_noise;          // a BFM inverts its payload as it enters reset
  gx_txn_t cut_requests[$];      // ARs and AWs of cut handshakes, with their sources
  int      cut_sources[$];
  int      cut_ar;
  int      cut_aw;
  int      cut_w;
  int      cut_r;
  int      cut_b;
  int      cut_w_tag;            // tag of the write whose W beat was cut
  string   cut_text;             // what the BFM cut last

  // Address pages: every page the region table names, and a few that it leaves unmapped
  longint mapped_pages[MaxNodes][$];
  longint unmapped_pages[$];

  function automatic void set_defaults();
    max_reads_out = 12;
    max_writes_out = 12;
    request_gap_pct = 30;
    w_gap_pct = 20;
    w_lead_pct = 30;
    w_lead_max = 4;
    rready_pct = 80;
    bready_pct = 80;
    id_pool = 5;
    wide_id_pct = 3;
    unmapped_pct = 4;
    hot_pct = 30;
    fixed_pct = 20;
    wrap_pct = 20;
    long_pct = 15;
    narrow_pct = 35;
    unaligned_pct = 30;
    lock_pct = 2;
    strobe_full_pct = 50;
    strobe_sparse_pct = 15;
    qos_high_pct = 0;
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 75;
    r_gap_pct = 15;
    latency_min = 1;
    latency_max = 30;
    interleave_pct = 30;
    error_pct = 0;
    exokay_pct = 0;
    crit_first = 0;
    stray_flood = 0;
    fill_gap_limit = -1;
    aw_back_to_back = 0;
    quiet = 0;
    mesh_cycle = 0;
    progress_cycle = 0;
    mesh_resets = 0;
    late_failures = 0;
    late_kinds.delete();
    for (int node = 0; node < MaxNodes; node++) begin
      read_queue[node].delete();
      write_queue[node].delete();
      random_reads[node] = 0;
      random_writes[node] = 0;
      reads_done[node] = 0;
      writes_done[node] = 0;
      rready_hold[node] = 0;
      bready_hold[node] = 0;
      w_hold[node] = 0;
      ar_accept_cycles[node].delete();
      aw_accept_cycles[node].delete();
      ready_hold[node] = 0;
      ar_ready_hold[node] = 0;
      response_hold[node] = 0;
      rready_drain[node] = -1.0;
      rready_lag[node] = 0;
      manager_idle[node] = 1;
      subordinate_idle[node] = 1;
      error_low[node] = 0;
      error_high[node] = 0;
      force_resp[node] = -1;
      stray_b[node] = -1;
      stray_r[node] = -1;
      stray_b_count[node] = 0;
      stray_r_count[node] = 0;
      ready_limit[node] = -1;
      read_time_limit[node] = -1;
      write_time_limit[node] = -1;
      crit_wlast_cycle[node].delete();
      ar_handshake_cycle[node] = 0;
      ar_present_cycle[node] = 0;
      ar_present_count[node] = 0;
      mapped_pages[node].delete();
      // Every node spreads its small ID pool over the whole 8-bit space
      for (int index = 0; index < 256; index++) id_map[node][index] = 8'(index);
      for (int index = 255; index > 0; index--) begin
        int other;
        logic [7:0] swap;
        other = $urandom_range(index);
        swap = id_map[node][index];
        id_map[node][index] = id_map[node][other];
        id_map[node][other] = swap;
      end
    end
    unmapped_pages.delete();
    handle_of_tag.delete();
    reset_noise = 0;
    cut_requests.delete();
    cut_sources.delete();
    cut_ar = 0;
    cut_aw = 0;
    cut_w = 0;
    cut_r = 0;
    cut_b = 0;
    cut_w_tag = -1;
    cut_text = "";
    for (int node = 0; node < MaxNodes; node++) begin
      cut_init[node] = 0;
      cut_tgt[node] = 0;
    end
  endfunction

  function automatic bit percent(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Each source draws AxCACHE and AxPROT from its own set, so that equal pieces of two sources
  // at one target can always be told apart
  function automatic void source_attributes(int node, int nodes, output logic [3:0] cache,
                                            output logic [2:0] prot);
    logic [3:0] legal[10] = '{4'b0000, 4'b0001, 4'b0010, 4'b0011, 4'b0110, 4'b0111, 4'b1010,
                              4'b1011, 4'b1110, 4'b1111};
    int share;
    int combo;
    share = 80 / nodes;
    combo = node * share + $urandom_range(share - 1);
    cache = legal[combo % 10];
    prot = 3'(combo / 10);
  endfunction

  function automatic int pick_id(int node);
    if (percent(wide_id_pct)) return $urandom_range(255);
    return id_map[node][$urandom_range(id_pool - 1)];
  endfunction

  function automatic longint pick_page(int node, int nodes);
    int target;
    int tries;
    if (unmapped_pages.size() != 0 && percent(unmapped_pct)) begin
      return unmapped_pages[$urandom_range(unmapped_pages.size() - 1)];
    end
    target = -1;
    tries = 0;
    while (target < 0 || mapped_pages[target].size() == 0) begin
      target = $urandom_range(nodes - 1);
      tries++;
      if (tries > 1000) fail("no mapped page to send traffic to");
    end
    return mapped_pages[target][$urandom_range(mapped_pages[target].size() - 1)];
  endfunction

  // A legal AXI4 burst inside one page
  function automatic gx_txn_t make_burst(int node, int nodes, bit write, longint page,
                                         int port_bytes, int id);
    gx_txn_t txn;
    int max_size;
    int z;
    int beats;
    int offset;
    int room;
    int pick;

    max_size = $clog2(port_bytes);
    txn.write = write;
    txn.id = 8'(id);
    txn.lock = 0;
    txn.tag = -1;
    txn.match_tag = -1;
    txn.qos = percent(qos_high_pct) ? 4'($urandom_range(15, 8)) : 4'($urandom_range(7));
    source_attributes(node, nodes, txn.cache, txn.prot);
    txn.size = percent(narrow_pct) ? $urandom_range(max_size) : max_size;
    z = 1 << txn.size;
    pick = $urandom_range(99);
    if (pick < fixed_pct) txn.burst = BurstFixed;
    else if (pick < fixed_pct + wrap_pct) txn.burst = BurstWrap;
    else txn.burst = BurstIncr;

    case (txn.burst)
      BurstWrap: begin
        beats = 2 << $urandom_range(3);
        offset = percent(hot_pct) ? $urandom_range(255) : $urandom_range(4095);
        offset = offset - offset % z;
        txn.len = beats - 1;
      end
      BurstFixed: begin
        beats = $urandom_range(16, 1);
        offset = percent(hot_pct) ? $urandom_range(255) : $urandom_range(4095);
        offset = offset - offset % z;
        if (percent(unaligned_pct)) offset += $urandom_range(z - 1);
        txn.len = beats - 1;
      end
      default: begin
        if (percent(long_pct)) beats = $urandom_range(256, 17);
        else beats = $urandom_range(16, 1);
        if (beats * z > 4096) beats = 4096 / z;
        room = 4096 - beats * z;
        offset = percent(hot_pct) ? $urandom_range(room < 256 ? room : 256) : $urandom_range(room);
        offset = offset - offset % z;
        if (percent(unaligned_pct)) offset += $urandom_range(z - 1);
        txn.len = beats - 1;
      end
    endcase
    txn.addr = (page << 12) + longint'(offset);

    if (beats == 1 && offset % z == 0 && percent(lock_pct)) txn.lock = 1;
    pick = $urandom_range(99);
    if (pick < strobe_full_pct) txn.strobe_mode = 0;
    else if (pick < strobe_full_pct + strobe_sparse_pct) txn.strobe_mode = 2;
    else txn.strobe_mode = 1;
    return txn;
  endfunction

  function automatic gx_txn_t random_txn(int node, int nodes, bit write, int port_bytes);
    return make_burst(node, nodes, write, pick_page(node, nodes), port_bytes, pick_id(node));
  endfunction

endpackage

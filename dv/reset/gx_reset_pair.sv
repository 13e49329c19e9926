// One initiator and its target of the reset testbench, driven and checked on their own clocks
module gx_reset_pair
  import gx_axi_pkg::*;
  import gx_reset_pkg::*;
#(
  parameter int Pair = 0,
  parameter int Init = 0,
  parameter int Tgt = 0,
  parameter longint Base = 'h100000,
  parameter int ManagerBytes = 8,
  parameter int SubBytes = 8
) (
  input  logic           clk,
  input  logic           rst_n,
  input  logic           init_clk,
  input  logic           init_rst_n,
  input  logic           tgt_clk,
  input  logic           tgt_rst_n,
  output gx_axi_req512_t init_req,
  input  gx_axi_rsp512_t init_rsp,
  input  gx_axi_req512_t tgt_req,
  output gx_axi_rsp512_t tgt_rsp,
  input  reset_kind_e    kind,
  input  bit             started,
  input  bit             map_ready,
  output bit             armed,
  output bit             first_done,
  output bit             finished
);

  // Addresses inside the window of the pair
  localparam longint Write1 = 'h0000;
  localparam longint Read1 = 'h1000;
  localparam longint Write2 = 'h2000;
  localparam longint Read2 = 'h3000;
  localparam longint Fresh = 'h5000;

  gx_reset_manager #(
    .Node     (Init),
    .PortBytes(ManagerBytes)
  ) u_manager (
    .clk  (init_clk),
    .rst_n(init_rst_n),
    .req  (init_req),
    .rsp  (init_rsp)
  );

  gx_reset_subordinate #(
    .Node     (Tgt),
    .PortBytes(SubBytes)
  ) u_subordinate (
    .clk  (tgt_clk),
    .rst_n(tgt_rst_n),
    .req  (tgt_req),
    .rsp  (tgt_rsp)
  );

  initial begin
    armed = 0;
    first_done = 0;
    finished = 0;
  end

  task automatic wait_mgr(int cycles);
    repeat (cycles) @(negedge init_clk);
  endtask

  task automatic wait_sub(int cycles);
    repeat (cycles) @(negedge tgt_clk);
  endtask

  task automatic wait_response(int id, bit write, int beats);
    while (u_manager.beats_of(id, write) < beats) wait_mgr(1);
  endtask

  // Read beats of one ID at the manager, against one expected answer
  function automatic void check_read(int id, longint addr, int beats, int first_error,
                                     logic [1:0] error, bit written, string what);
    int beat;
    beat = 0;
    foreach (u_manager.r_log[i]) begin
      rsp_rec_t r;
      r = u_manager.r_log[i];
      if (r.id != id) continue;
      if (beat >= beats) $fatal(1, "pair %0d %s: R beat %0d of ID %0d is one too many", Pair, what, beat, id);
      if (r.last != (beat == beats - 1)) $fatal(1, "pair %0d %s: RLAST %0b on beat %0d", Pair, what, r.last, beat);
      if (beat >= first_error) begin
        if (r.resp != error || r.data != '0) begin
          $fatal(1, "pair %0d %s: beat %0d RRESP %0d data zero %0b, expected RRESP %0d with zero data",
                 Pair, what, beat, r.resp, r.data == '0, error);
        end
      end else begin
        if (r.resp != 2'b00) $fatal(1, "pair %0d %s: beat %0d RRESP %0d, expected OKAY", Pair, what, beat, r.resp);
        for (int lane = 0; lane < ManagerBytes; lane++) begin
          longint byte_addr;
          logic [7:0] expected;
          byte_addr = addr + beat * ManagerBytes + lane;
          expected = written ? write_byte(byte_addr) : fresh_byte(byte_addr);
          if (r.data[lane*8+:8] != expected) begin
            $fatal(1, "pair %0d %s: beat %0d byte at 0x%0h is 0x%02h, expected 0x%02h", Pair, what, beat,
                   byte_addr, r.data[lane*8+:8], expected);
          end
        end
        if ((r.data >> (ManagerBytes * 8)) != '0) $fatal(1, "pair %0d %s: data above the port width", Pair, what);
      end
      beat++;
    end
    if (beat != beats) $fatal(1, "pair %0d %s: %0d R beats of ID %0d, expected %0d", Pair, what, beat, id, beats);
  endfunction

  function automatic void check_write(int id, int count, logic [1:0] resp, string what);
    int seen;
    seen = 0;
    foreach (u_manager.b_log[i]) begin
      if (u_manager.b_log[i].id != id) continue;
      seen++;
      if (u_manager.b_log[i].resp != resp) begin
        $fatal(1, "pair %0d %s: BRESP %0d, expected %0d", Pair, what, u_manager.b_log[i].resp, resp);
      end
    end
    if (seen != count) $fatal(1, "pair %0d %s: %0d B responses of ID %0d, expected %0d", Pair, what, seen, id, count);
  endfunction

  // Requests at the subordinate, counted per address
  function automatic int taken_at(bit write, longint addr, int len);
    int count;
    ax_rec_t log[$];
    count = 0;
    log = write ? u_subordinate.aw_log : u_subordinate.ar_log;
    foreach (log[i]) begin
      if (log[i].addr != addr) continue;
      count++;
      if (log[i].len != len || log[i].size != $clog2(ManagerBytes) || log[i].burst != 1) begin
        $fatal(1, "pair %0d: %s at 0x%0h has AxLEN %0d AxSIZE %0d AxBURST %0d", Pair, write ? "AW" : "AR",
               addr, log[i].len, log[i].size, log[i].burst);
      end
    end
    return count;
  endfunction

  function automatic void check_target(int write2, int read2, int first_read);
    int known;
    if (taken_at(1, Base + Write1, 3) != 1) $fatal(1, "pair %0d: the first write reached the target %0d times", Pair, taken_at(1, Base + Write1, 3));
    if (taken_at(1, Base + Write2, 3) != write2) $fatal(1, "pair %0d: the held write reached the target %0d times, expected %0d", Pair, taken_at(1, Base + Write2, 3), write2);
    if (taken_at(1, Base + Fresh, 3) != 1) $fatal(1, "pair %0d: the new write reached the target %0d times", Pair, taken_at(1, Base + Fresh, 3));
    if (taken_at(0, Base + Read1, 1) != 1) $fatal(1, "pair %0d: the first read reached the target %0d times", Pair, taken_at(0, Base + Read1, 1));
    if (taken_at(0, Base + Read2, 1) != read2) $fatal(1, "pair %0d: the held read reached the target %0d times, expected %0d", Pair, taken_at(0, Base + Read2, 1), read2);
    if (taken_at(0, Base + Write1, 1) != first_read) $fatal(1, "pair %0d: the first-cycle read reached the target %0d times, expected %0d", Pair, taken_at(0, Base + Write1, 1), first_read);
    if (taken_at(0, Base + Fresh, 3) != 1) $fatal(1, "pair %0d: the new read reached the target %0d times", Pair, taken_at(0, Base + Fresh, 3));
    known = 2 + write2;
    if (u_subordinate.aw_log.size() != known) $fatal(1, "pair %0d: %0d AWs at the target, expected %0d", Pair, u_subordinate.aw_log.size(), known);
    known = 2 + read2 + first_read;
    if (u_subordinate.ar_log.size() != known) $fatal(1, "pair %0d: %0d ARs at the target, expected %0d", Pair, u_subordinate.ar_log.size(), known);
    if (u_subordinate.writes.size() != 0) $fatal(1, "pair %0d: %0d writes still owe W beats at the target", Pair, u_subordinate.writes.size());
  endfunction

  function automatic realtime first_read_accepted();
    foreach (u_manager.ar_log[i]) if (u_manager.ar_log[i].id == 5) return u_manager.ar_log[i].taken;
    $fatal(1, "pair %0d: first-cycle read never accepted", Pair);
    return 0;
  endfunction

  task automatic run();
    realtime accepted;
    realtime owed_done;
    int first_read;

    // Responses held at the manager
    wait (started);
    wait_mgr(1);
    u_manager.hold_resp = 1;
    u_manager.write(1, Base + Write1, 3);
    u_manager.read(2, Base + Read1, 1);
    while (!(init_rsp.b_valid && init_rsp.r_valid && u_subordinate.b_taken.exists(Base + Write1)
             && u_subordinate.r_last_taken.exists(Base + Read1))) wait_mgr(1);

    // Requests held at the subordinate, two W beats taken before AWREADY
    wait_sub(1);
    u_subordinate.aw_enable = 0;
    u_subordinate.ar_enable = 0;
    u_subordinate.w_budget = 2;
    u_subordinate.zero_fill_ok = kind == ResetMesh;
    wait_mgr(1);
    u_manager.write(3, Base + Write2, 3);
    u_manager.read(4, Base + Read2, 1);
    while (!(u_subordinate.w_budget == 0 && tgt_req.aw_valid && tgt_req.w_valid
             && tgt_req.ar_valid)) wait_sub(1);
    armed = 1;

    // Access in the first cycle after the release
    case (kind)
      ResetMesh:      @(posedge rst_n);
      ResetInitiator: @(posedge init_rst_n);
      default:        @(posedge tgt_rst_n);
    endcase
    u_manager.read(5, Base + Write1, 1);

    fork
      begin
        wait_mgr(30);
        u_manager.hold_resp = 0;
      end
      begin
        wait_sub(30);
        u_subordinate.aw_enable = 1;
        u_subordinate.ar_enable = 1;
        u_subordinate.w_budget = -1;
      end
    join
    wait_response(5, 0, 2);
    first_done = 1;

    // New write and read of one address
    wait (map_ready);
    wait_mgr(1);
    u_manager.write(6, Base + Fresh, 3);
    wait_response(6, 1, 1);
    wait_mgr(1);
    u_manager.read(7, Base + Fresh, 3);
    wait_response(7, 0, 4);
    repeat (300) @(negedge clk);

    // Outcomes
    accepted = first_read_accepted();
    check_write(6, 1, 2'b00, "new write");
    check_read(7, Base + Fresh, 4, 4, 2'b00, 1, "new read");
    case (kind)
      ResetMesh: begin
        check_write(1, 1, 2'b00, "held B");
        check_write(3, 1, 2'b10, "write held at the target");
        check_read(2, Base + Read1, 2, 1, 2'b10, 0, "held R");
        check_read(4, Base + Read2, 2, 0, 2'b10, 0, "read held at the target");
        check_read(5, Base + Write1, 2, 0, 2'b11, 0, "first-cycle read");
        check_target(1, 1, 0);
        owed_done = 0;
        foreach (u_manager.r_log[i]) if (u_manager.r_log[i].id inside {2, 4} && u_manager.r_log[i].taken > owed_done) owed_done = u_manager.r_log[i].taken;
        foreach (u_manager.b_log[i]) if (u_manager.b_log[i].id inside {1, 3} && u_manager.b_log[i].taken > owed_done) owed_done = u_manager.b_log[i].taken;
        if (accepted <= owed_done) $fatal(1, "pair %0d: first-cycle read accepted at %0t before the owed completions ended at %0t", Pair, accepted, owed_done);
        owed_done = u_subordinate.b_taken[Base + Write2];
        if (u_subordinate.r_last_taken[Base + Read2] > owed_done) owed_done = u_subordinate.r_last_taken[Base + Read2];
        foreach (u_subordinate.aw_log[i]) if (u_subordinate.aw_log[i].addr == Base + Fresh && u_subordinate.aw_log[i].shown <= owed_done) $fatal(1, "pair %0d: new AW presented before the owed responses arrived", Pair);
        foreach (u_subordinate.ar_log[i]) if (u_subordinate.ar_log[i].addr == Base + Fresh && u_subordinate.ar_log[i].shown <= owed_done) $fatal(1, "pair %0d: new AR presented before the owed responses arrived", Pair);
        $display("pair %0d: %0d zero-strobe W beats completed the held write", Pair, u_subordinate.zero_beats);
      end
      ResetInitiator: begin
        check_write(1, 0, 2'b00, "held B");
        check_write(3, 0, 2'b00, "write held at the target");
        check_read(2, Base + Read1, 0, 0, 2'b00, 0, "held R");
        check_read(4, Base + Read2, 0, 0, 2'b00, 0, "read held at the target");
        check_read(5, Base + Write1, 2, 2, 2'b00, 1, "first-cycle read");
        check_target(1, 1, 1);
        if (u_subordinate.zero_beats != 0) $fatal(1, "pair %0d: %0d zero-strobe W beats after the initiator reset", Pair, u_subordinate.zero_beats);
        owed_done = u_subordinate.b_taken[Base + Write2];
        if (u_subordinate.r_last_taken[Base + Read2] > owed_done) owed_done = u_subordinate.r_last_taken[Base + Read2];
        if (accepted <= owed_done) $fatal(1, "pair %0d: first-cycle read accepted at %0t before the held transactions ended at %0t", Pair, accepted, owed_done);
      end
      default: begin
        check_write(1, 1, 2'b00, "held B");
        check_write(3, 1, 2'b10, "write held at the target");
        check_read(2, Base + Read1, 2, 2, 2'b00, 0, "held R");
        check_read(4, Base + Read2, 2, 0, 2'b10, 0, "read held at the target");
        first_read = taken_at(0, Base + Write1, 1);
        if (first_read == 0) check_read(5, Base + Write1, 2, 0, 2'b10, 0, "first-cycle read");
        else check_read(5, Base + Write1, 2, 2, 2'b00, 1, "first-cycle read");
        check_target(0, 0, first_read);
        $display("pair %0d: first-cycle read %s", Pair, first_read ? "performed" : "answered with SLVERR");
      end
    endcase
    finished = 1;
  endtask

  initial run();

endmodule

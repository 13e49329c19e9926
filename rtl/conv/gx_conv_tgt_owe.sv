// Port side of a target converter through a mesh reset
//
// While the mesh is up, requests pass from the mesh side to the subordinate and
// responses back, and we count what the subordinate still owes. When the mesh
// goes down, a presented AR, AW or W stays until its handshake, a W burst whose
// AW has been presented is finished with zero-strobe beats, and the responses
// still owed are taken and dropped. New requests are presented again once the
// mesh is back and nothing is owed. With Capture set (mesh-clock port) the
// presented requests are held here, because the mesh side drops them in reset.
module gx_conv_tgt_owe #(
  parameter int unsigned AxWidth = 73,
  parameter int unsigned DataWidth = 64,
  parameter bit Capture = 1'b0,
  parameter int unsigned OwedDepth = 2,
  parameter int unsigned CountWidth = 9,
  parameter int unsigned LevelWidth = 5,
  parameter int unsigned WStartMargin = 0
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   mesh_down,
  // requests from the mesh side
  input  logic                   up_aw_valid,
  output logic                   up_aw_ready,
  input  logic [    AxWidth-1:0] up_aw,
  input  logic [            7:0] up_aw_len,
  input  logic                   up_w_valid,
  output logic                   up_w_ready,
  input  logic [  DataWidth-1:0] up_w_data,
  input  logic [DataWidth/8-1:0] up_w_strb,
  input  logic                   up_w_last,
  input  logic [ LevelWidth-1:0] up_w_level,
  input  logic                   up_ar_valid,
  output logic                   up_ar_ready,
  input  logic [    AxWidth-1:0] up_ar,
  // responses to the mesh side
  output logic                   up_r_valid,
  input  logic                   up_r_ready,
  output logic                   up_b_valid,
  input  logic                   up_b_ready,
  // subordinate
  output logic                   aw_valid,
  input  logic                   aw_ready,
  output logic [    AxWidth-1:0] aw,
  output logic                   w_valid,
  input  logic                   w_ready,
  output logic [  DataWidth-1:0] w_data,
  output logic [DataWidth/8-1:0] w_strb,
  output logic                   w_last,
  output logic                   ar_valid,
  input  logic                   ar_ready,
  output logic [    AxWidth-1:0] ar,
  input  logic                   r_valid,
  output logic                   r_ready,
  input  logic                   r_last,
  input  logic                   b_valid,
  output logic                   b_ready
);

  typedef logic [CountWidth-1:0] count_t;

  // Drain state
  logic   drain_q;
  count_t reads_q;
  count_t writes_q;
  logic   owed_empty;
  logic   owed_full;
  logic   unused_owed_full;
  logic   aw_fire;
  logic   w_fire;
  logic   ar_fire;
  logic   r_done;
  logic   b_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b1;
    end else if (mesh_down) begin
      drain_q <= 1'b1;
    end else if (reads_q == '0 && writes_q == '0 && owed_empty && !aw_valid && !ar_valid) begin
      drain_q <= 1'b0;
    end
  end

  assign aw_fire = aw_valid && aw_ready;
  assign w_fire  = w_valid && w_ready;
  assign ar_fire = ar_valid && ar_ready;
  assign r_done  = r_valid && r_ready && r_last;
  assign b_done  = b_valid && b_ready;

  // A response with nothing outstanding (a stray ID) must not wrap the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      reads_q  <= reads_q + count_t'(ar_fire) - count_t'(r_done && reads_q != '0);
      writes_q <= writes_q + count_t'(aw_fire) - count_t'(b_done && writes_q != '0);
    end
  end

  // Presented requests
  logic                   aw_shown_q;
  logic                   ar_shown_q;
  logic                   w_shown_q;
  logic [    AxWidth-1:0] aw_hold_q;
  logic [    AxWidth-1:0] ar_hold_q;
  logic [  DataWidth-1:0] w_data_hold_q;
  logic [DataWidth/8-1:0] w_strb_hold_q;
  logic                   w_last_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_shown_q <= 1'b0;
      ar_shown_q <= 1'b0;
      w_shown_q  <= 1'b0;
    end else begin
      aw_shown_q <= aw_valid && !aw_ready;
      ar_shown_q <= ar_valid && !ar_ready;
      w_shown_q  <= w_valid && !w_ready;
    end
  end

  // A held request from before a mesh reset is not the one the mesh side
  // presents afterwards, so its handshake must not take that one
  logic aw_stale_q;
  logic ar_stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_stale_q <= 1'b0;
      ar_stale_q <= 1'b0;
    end else begin
      aw_stale_q <= Capture && aw_valid && !aw_ready && (aw_stale_q || mesh_down);
      ar_stale_q <= Capture && ar_valid && !ar_ready && (ar_stale_q || mesh_down);
    end
  end

  if (Capture) begin : g_capture
    always_ff @(posedge clk) begin
      aw_hold_q     <= aw;
      ar_hold_q     <= ar;
      w_data_hold_q <= w_data;
      w_strb_hold_q <= w_strb;
      w_last_hold_q <= w_last;
    end
  end else begin : g_no_capture
    assign aw_hold_q     = '0;
    assign ar_hold_q     = '0;
    assign w_data_hold_q = '0;
    assign w_strb_hold_q = '0;
    assign w_last_hold_q = 1'b0;
  end

  // AW, presented only once every earlier W burst is complete at the port.
  // Requests cross in separate FIFOs, so the target interface having sent the
  // last W beat does not mean that the subordinate has seen it.
  logic aw_new;

  assign aw_new      = up_aw_valid && !drain_q && owed_empty;
  assign aw_valid    = aw_shown_q || aw_new;
  assign aw          = (Capture && aw_shown_q) ? aw_hold_q : up_aw;
  assign up_aw_ready = (aw_fire && !aw_stale_q) || (mesh_down && !aw_shown_q);

  // AR
  assign ar_valid    = ar_shown_q || (up_ar_valid && !drain_q);
  assign ar          = (Capture && ar_shown_q) ? ar_hold_q : up_ar;
  assign up_ar_ready = (ar_fire && !ar_stale_q) || (mesh_down && !ar_shown_q);

  // W beats owed to presented AWs, oldest first
  logic   owed_push;
  count_t owed_head;
  logic   owed_last;

  assign owed_push        = aw_valid && !aw_shown_q;
  assign unused_owed_full = owed_full;

  gx_conv_owed #(
    .Depth     (OwedDepth),
    .CountWidth(CountWidth)
  ) u_owed (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (owed_push),
    .push_len (up_aw_len),
    .beat     (w_fire),
    .empty    (owed_empty),
    .full     (owed_full),
    .head     (owed_head),
    .head_last(owed_last)
  );

  // W from the mesh side, or zero-strobe fill for every burst whose AW was
  // presented before the mesh went down, even if the mesh is back before the
  // fill ends. A beat with no presented AW in front of it belongs to a dropped
  // AW, and so does an unpresented beat while the mesh is down.
  logic fill_q;
  logic orphan;
  logic w_from_hold;
  logic w_from_up;
  logic w_fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_q <= 1'b0;
    else if (owed_empty) fill_q <= 1'b0;
    else if (mesh_down) fill_q <= 1'b1;
  end

  // The presented beat is the one the mesh side presents, which a held copy
  // stops being once the mesh goes down
  logic w_is_up_q;
  logic w_up_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_is_up_q <= 1'b0;
    else w_is_up_q <= w_up_now && !w_ready && !(Capture && mesh_down);
  end

  // Once WVALID rises the beats of a burst must follow back to back, so a
  // burst starts only when the crossing holds all of it, or half of it plus
  // the margin. The margin covers the pointer synchronizers, so a port clock
  // up to twice the mesh clock never drains the crossing mid-burst while the
  // mesh side adds a beat each mesh cycle.
  logic w_started_q;
  logic w_start_ok;
  logic w_level_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_started_q <= 1'b0;
    else if (w_fire) w_started_q <= !w_last;
  end

  if (WStartMargin == 0) begin : g_no_start_level
    logic unused_level;
    assign unused_level = ^{up_w_level, owed_head};
    assign w_level_ok   = 1'b1;
  end else begin : g_start_level
    count_t level;
    assign level = count_t'(up_w_level);
    assign w_level_ok = level >= owed_head ||
        level >= ((owed_head + 1'b1) >> 1) + count_t'(WStartMargin);
  end

  assign w_start_ok = w_started_q || w_is_up_q || w_level_ok;
  assign orphan = fill_q || mesh_down;
  assign w_from_hold = Capture && w_shown_q;
  assign w_from_up   = !w_from_hold && up_w_valid && !owed_empty && (!orphan || w_is_up_q) &&
      w_start_ok;
  assign w_fill = !w_from_hold && !w_from_up && !owed_empty && orphan;
  assign w_valid = w_from_hold || w_from_up || w_fill;
  assign w_up_now = w_from_up || (w_from_hold && w_is_up_q);
  assign up_w_ready = (w_fire && w_up_now) || (mesh_down && !w_is_up_q);

  always_comb begin
    w_data = up_w_data;
    w_strb = up_w_strb;
    w_last = up_w_last;
    if (w_from_hold) begin
      w_data = w_data_hold_q;
      w_strb = w_strb_hold_q;
      w_last = w_last_hold_q;
    end else if (w_fill) begin
      w_data = '0;
      w_strb = '0;
      w_last = owed_last;
    end
  end

  // Responses owed by the subordinate are dropped while draining. READY
  // stays low in reset and the cycle after it.
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign up_r_valid = r_valid && !drain_q;
  assign r_ready    = live_q && (drain_q || mesh_down || up_r_ready);
  assign up_b_valid = b_valid && !drain_q;
  assign b_ready    = live_q && (drain_q || mesh_down || up_b_ready);

`ifndef SYNTHESIS
  // verilog_format: off
  w_only_after_aw : assert property (@(posedge clk) disable iff (!rst_n)
      w_valid |-> !owed_empty);

  wlast_ends_owed_burst : assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> w_last == owed_last);

  aw_held : assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(aw));

  w_held : assert property (@(posedge clk) disable iff (!rst_n)
      w_valid && !w_ready |=> w_valid && $stable({w_data, w_strb, w_last}));

  ar_held : assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(ar));
  // verilog_format: on
`endif

endmodule

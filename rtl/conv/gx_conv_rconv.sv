// Read data width converter
//
// Each accepted read burst is queued per ID with its address state, because
// responses of different IDs may come back in any order. Every input beat looks
// up the head burst of its ID and walks one step. A wider input beat gives the
// output the chunk of its address, and narrower input beats are gathered into
// one output beat (per queue when the source interleaves IDs) with the most
// severe RRESP. A wider input beat of a packed burst is held and gives one
// output beat per step until its bytes are used up. A beat of an ID with
// nothing queued passes unconverted. A flush forgets every queued burst.
// With Cut set, a flush keeps the partly gathered beat of each queue, and
// while no beat is presented the outputs show that beat for cut_key, so that a
// port reset can answer it with the bytes already received. With WalkEach
// set, every queue's head burst is walked on its own and the input ID only
// selects the result, which keeps the walk off the path from the input beat.
// With LookStage set, an input beat is taken into a stage register together
// with the lookup of its ID, and is converted from there one cycle later.
module gx_conv_rconv
  import gx_conv_pkg::*;
#(
  parameter int unsigned InBytesLog = 5,
  parameter int unsigned OutBytesLog = 3,
  parameter int unsigned KeyWidth = 8,
  parameter int unsigned NumSlots = 16,
  parameter bit Cam = 1'b1,
  parameter int unsigned Depth = 32,
  parameter bit PerSlot = 1'b0,
  parameter bit Cut = 1'b0,
  parameter bit WalkEach = 1'b0,
  parameter bit LookStage = 1'b0,
  // Bursts can be packed, so the queues keep the pack flag
  parameter bit Pack = 1'b1,
  localparam int unsigned InWidth = 8 << InBytesLog,
  localparam int unsigned OutWidth = 8 << OutBytesLog
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                flush,
  // accepted bursts
  input  logic                burst_valid,
  output logic                burst_ready,
  input  logic [KeyWidth-1:0] burst_key,
  input  logic [        11:0] burst_addr,
  input  logic [         7:0] burst_len,
  input  logic [         2:0] burst_size,
  input  logic [         1:0] burst_type,
  input  logic                burst_pack,
  // input beats
  input  logic                in_valid,
  output logic                in_ready,
  input  logic [KeyWidth-1:0] in_id,
  input  logic [ InWidth-1:0] in_data,
  input  logic [         1:0] in_resp,
  input  logic                in_last,
  // output beats
  output logic                out_valid,
  input  logic                out_ready,
  output logic [KeyWidth-1:0] out_id,
  output logic [OutWidth-1:0] out_data,
  output logic [         1:0] out_resp,
  output logic                out_last,
  // partly gathered beat answered after a port reset
  input  logic [KeyWidth-1:0] cut_key = '0,
  input  logic                cut_take = 1'b0
);

  localparam int unsigned NarrowLog = (InBytesLog < OutBytesLog) ? InBytesLog : OutBytesLog;
  localparam int unsigned WideLog = (InBytesLog < OutBytesLog) ? OutBytesLog : InBytesLog;
  localparam int unsigned ChunkWidth = (WideLog > NarrowLog) ? WideLog - NarrowLog : 1;
  localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned NumAcc = PerSlot ? NumSlots : 1;
  localparam int unsigned AccWidth = (NumAcc > 1) ? $clog2(NumAcc) : 1;

  typedef struct packed {
    logic [11:0] addr;
    logic [11:0] start;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  wrap_len;
    logic [7:0]  left;
    logic        pack;
  } info_t;

  localparam int unsigned InfoWidth = $bits(info_t);

  // Pool layout. Every burst is pushed with start equal to addr and wrap_len
  // equal to the low bits of left, so the tracker's pool stores one of each
  // pair, and the pack flag only where bursts can be packed.
  localparam logic [7:0] PoolZero = 8'hfe;

  function automatic int unsigned info_bit(info_t marked);
    for (int bit_index = 0; bit_index < InfoWidth; bit_index++) begin
      if (marked[bit_index]) return bit_index;
    end
    return 0;
  endfunction

  function automatic logic [InfoWidth-1:0][7:0] pool_layout();
    logic  [InfoWidth-1:0][7:0] source;
    info_t                      kept;
    info_t                      copy;
    source = '1;
    for (int bit_index = 0; bit_index < $bits(kept.addr); bit_index++) begin
      kept                   = '0;
      copy                   = '0;
      kept.addr[bit_index]   = 1'b1;
      copy.start[bit_index]  = 1'b1;
      source[info_bit(copy)] = 8'(info_bit(kept));
    end
    for (int bit_index = 0; bit_index < $bits(copy.wrap_len); bit_index++) begin
      kept                     = '0;
      copy                     = '0;
      kept.left[bit_index]     = 1'b1;
      copy.wrap_len[bit_index] = 1'b1;
      source[info_bit(copy)]   = 8'(info_bit(kept));
    end
    if (!Pack) begin
      copy                   = '0;
      copy.pack              = 1'b1;
      source[info_bit(copy)] = PoolZero;
    end
    return source;
  endfunction

  localparam logic [InfoWidth-1:0][7:0] PoolSource = pool_layout();

  // Beat being converted
  logic                  src_valid;
  logic  [ KeyWidth-1:0] src_id;
  logic  [  InWidth-1:0] src_data;
  logic  [          1:0] src_resp;
  logic                  src_last;
  logic                  look_load;

  // Burst queues
  info_t                 push_info;
  logic                  hit;
  logic  [SlotWidth-1:0] slot;
  info_t                 cur;
  info_t [ NumSlots-1:0] heads;
  info_t                 next;
  logic                  step;
  logic                  take;
  logic                  in_done;
  logic                  first_valid;
  logic  [ KeyWidth-1:0] first_key;
  logic                  unused_first;

  assign push_info = '{
      addr: burst_addr,
      start: burst_addr,
      size: burst_size,
      burst: burst_type,
      wrap_len: burst_len[3:0],
      left: burst_len,
      pack: burst_pack
    };

  gx_conv_track #(
    .KeyWidth  (KeyWidth),
    .NumSlots  (NumSlots),
    .Cam       (Cam),
    .Depth     (Depth),
    .InfoWidth (InfoWidth),
    .PoolSource(PoolSource),
    .LookStage (LookStage)
  ) u_track (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .push_valid (burst_valid),
    .push_ready (burst_ready),
    .push_key   (burst_key),
    .push_info  (push_info),
    .look_load  (look_load),
    .look_key   (in_id),
    .look_hit   (hit),
    .look_slot  (slot),
    .look_info  (cur),
    .head_info  (heads),
    .update     (step && hit),
    .pop        (take && src_last),
    .pop_pick   (in_done && src_last),
    .update_info(next),
    .first_valid(first_valid),
    .first_key  (first_key)
  );

  assign unused_first = ^{first_valid, first_key};

  // One step of the head burst
  logic [ChunkWidth-1:0] chunk;
  logic                  beat_end;
  logic                  burst_end;
  logic                  wide_end;

  if (WalkEach) begin : g_walk_each
    logic [NumSlots-1:0][ChunkWidth-1:0] each_chunk;
    logic [NumSlots-1:0]                 each_beat_end;
    logic [NumSlots-1:0]                 each_burst_end;
    logic [NumSlots-1:0]                 each_wide_end;
    logic [NumSlots-1:0][          11:0] each_addr;
    logic [NumSlots-1:0][           7:0] each_left;

    for (genvar queue = 0; queue < NumSlots; queue++) begin : g_queue
      gx_conv_walk #(
        .NarrowLog(NarrowLog),
        .WideLog  (WideLog)
      ) u_walk (
        .addr     (heads[queue].addr),
        .start    (heads[queue].start),
        .size     (heads[queue].size),
        .burst    (heads[queue].burst),
        .wrap_len (heads[queue].wrap_len),
        .left     (heads[queue].left),
        .pack     (heads[queue].pack),
        .chunk    (each_chunk[queue]),
        .beat_end (each_beat_end[queue]),
        .burst_end(each_burst_end[queue]),
        .next_addr(each_addr[queue]),
        .next_left(each_left[queue]),
        .wide_end (each_wide_end[queue])
      );
    end

    assign chunk     = each_chunk[slot];
    assign beat_end  = each_beat_end[slot];
    assign burst_end = each_burst_end[slot];
    assign wide_end  = each_wide_end[slot];
    assign next.addr = each_addr[slot];
    assign next.left = each_left[slot];

    // The walkers read the heads, so only the kept fields are taken from cur
    logic unused_cur;
    assign unused_cur = ^{cur.addr, cur.left};
  end else begin : g_walk_one
    logic unused_heads;
    assign unused_heads = ^heads;

    gx_conv_walk #(
      .NarrowLog(NarrowLog),
      .WideLog  (WideLog)
    ) u_walk (
      .addr     (cur.addr),
      .start    (cur.start),
      .size     (cur.size),
      .burst    (cur.burst),
      .wrap_len (cur.wrap_len),
      .left     (cur.left),
      .pack     (cur.pack),
      .chunk    (chunk),
      .beat_end (beat_end),
      .burst_end(burst_end),
      .next_addr(next.addr),
      .next_left(next.left),
      .wide_end (wide_end)
    );
  end

  assign next.start    = cur.start;
  assign next.size     = cur.size;
  assign next.burst    = cur.burst;
  assign next.wrap_len = cur.wrap_len;
  assign next.pack     = cur.pack;

  // The walk's own burst end is only checked against RLAST
  logic unused_burst_end;
  assign unused_burst_end = burst_end;

  // Output register
  logic                out_valid_q;
  logic [KeyWidth-1:0] out_id_q;
  logic [OutWidth-1:0] out_data_q;
  logic [         1:0] out_resp_q;
  logic                out_last_q;
  logic                emit;
  logic [OutWidth-1:0] beat_data;
  logic [         1:0] beat_resp;

  // A beat is taken once its last output step is made
  assign step = src_valid && (!out_valid_q || out_ready);
  assign take = step && in_done;
  assign emit = step && (beat_end || !hit);

  if (LookStage) begin : g_stage
    logic                stage_valid_q;
    logic [KeyWidth-1:0] stage_id_q;
    logic [ InWidth-1:0] stage_data_q;
    logic [         1:0] stage_resp_q;
    logic                stage_last_q;

    // A flush drops the staged beat and takes one input beat a cycle
    assign in_ready  = flush || !stage_valid_q || take;
    assign look_load = in_valid && in_ready && !flush;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q <= 1'b0;
      end else if (flush) begin
        stage_valid_q <= 1'b0;
      end else if (look_load) begin
        stage_valid_q <= 1'b1;
      end else if (take) begin
        stage_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (look_load) begin
        stage_id_q   <= in_id;
        stage_data_q <= in_data;
        stage_resp_q <= in_resp;
        stage_last_q <= in_last;
      end
    end

    assign src_valid = stage_valid_q;
    assign src_id    = stage_id_q;
    assign src_data  = stage_data_q;
    assign src_resp  = stage_resp_q;
    assign src_last  = stage_last_q;
  end else begin : g_no_stage
    assign in_ready  = (!out_valid_q || out_ready) && in_done;
    assign look_load = 1'b1;
    assign src_valid = in_valid;
    assign src_id    = in_id;
    assign src_data  = in_data;
    assign src_resp  = in_resp;
    assign src_last  = in_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (emit) begin
      out_valid_q <= 1'b1;
    end else if (out_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_id_q   <= src_id;
      out_data_q <= beat_data;
      out_resp_q <= beat_resp;
      out_last_q <= src_last && in_done;
    end
  end

  logic [OutWidth-1:0] cut_data;
  logic [         1:0] cut_resp;
  logic                cut_show;

  assign cut_show  = Cut && !out_valid_q;
  assign out_valid = out_valid_q;
  assign out_id    = out_id_q;
  assign out_data  = cut_show ? cut_data : out_data_q;
  assign out_resp  = cut_show ? cut_resp : out_resp_q;
  assign out_last  = out_last_q;

  // Data lanes
  if (InBytesLog > OutBytesLog) begin : g_select
    logic unused_slot;
    assign unused_slot = ^slot;
    assign in_done     = wide_end || !hit;
    assign beat_data   = hit ? src_data[chunk*OutWidth+:OutWidth] : src_data[OutWidth-1:0];
    assign beat_resp   = src_resp;
    assign cut_data    = '0;
    assign cut_resp    = RespSlverr;

    logic unused_cut;
    assign unused_cut = ^{cut_key, cut_take};
  end else if (InBytesLog < OutBytesLog) begin : g_gather
    logic unused_wide_end;
    assign unused_wide_end = wide_end;
    assign in_done         = 1'b1;

    // RRESP codes rank by value (DECERR over SLVERR over EXOKAY over OKAY)
    logic [          NumAcc-1:0][OutWidth/InWidth-1:0][InWidth-1:0] acc_q;
    logic [          NumAcc-1:0][                 1:0]              acc_resp_q;
    logic [OutWidth/InWidth-1:0][         InWidth-1:0]              acc_data;
    logic [                 1:0]                                    acc_resp;
    logic [        AccWidth-1:0]                                    acc;

    // Chunks of the beat being gathered, kept through a flush until the beat
    // is answered. A beat is never gathered and answered in the same cycle,
    // because answers come only once the port's responses are all through.
    logic [          NumAcc-1:0][OutWidth/InWidth-1:0]              got_q;
    logic [        AccWidth-1:0]                                    cut_acc;

    if (NumAcc > 1) begin : g_cut_slot
      logic unused_cut_high;
      assign cut_acc         = AccWidth'(cut_key);
      assign unused_cut_high = ^(cut_key >> AccWidth);
    end else begin : g_cut_single
      logic unused_cut_key;
      assign unused_cut_key = ^cut_key;
      assign cut_acc        = '0;
    end

    if (NumAcc > 1) begin : g_per_slot
      assign acc      = slot;
      assign acc_data = acc_q[acc];
      assign acc_resp = acc_resp_q[acc];
    end else begin : g_single
      logic unused_slot;
      assign unused_slot = ^slot;
      assign acc         = '0;
      assign acc_data    = acc_q[0];
      assign acc_resp    = acc_resp_q[0];
    end

    always_comb begin
      beat_data = acc_data;
      beat_data[chunk*InWidth+:InWidth] = src_data;
      beat_resp = src_resp;
      if (!hit) beat_data = {(OutWidth / InWidth) {src_data}};
      else if (acc_resp > src_resp) beat_resp = acc_resp;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_resp_q <= '0;
      end else if (flush && !Cut) begin
        acc_resp_q <= '0;
      end else if (take && hit) begin
        acc_resp_q[acc] <= beat_end ? 2'd0 : beat_resp;
      end else if (cut_take) begin
        acc_resp_q[cut_acc] <= '0;
      end
    end

    always_ff @(posedge clk) begin
      if (take && hit) acc_q[acc][chunk] <= src_data;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        got_q <= '0;
      end else if (flush && !Cut) begin
        got_q <= '0;
      end else if (take && hit) begin
        if (beat_end) got_q[acc] <= '0;
        else got_q[acc][chunk] <= 1'b1;
      end else if (cut_take) begin
        got_q[cut_acc] <= '0;
      end
    end

    // Chunks not received read as zero, and they count as SLVERR
    always_comb begin
      for (int part = 0; part < OutWidth / InWidth; part++) begin
        cut_data[part*InWidth+:InWidth] = got_q[cut_acc][part] ? acc_q[cut_acc][part] : '0;
      end
      cut_resp = (acc_resp_q[cut_acc] > RespSlverr) ? acc_resp_q[cut_acc] : RespSlverr;
    end
  end else begin : g_pass
    logic unused_slot;
    assign unused_slot = ^{slot, chunk, wide_end};
    assign in_done     = 1'b1;
    assign beat_data   = src_data;
    assign beat_resp   = src_resp;
    assign cut_data    = '0;
    assign cut_resp    = RespSlverr;

    logic unused_cut;
    assign unused_cut = ^{cut_key, cut_take};
  end

`ifndef SYNTHESIS
  // verilog_format: off
  last_matches_walk : assert property (@(posedge clk) disable iff (!rst_n)
      take && hit |-> src_last == burst_end);

  out_valid_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid);

  out_payload_stable : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> $stable({out_id, out_data, out_resp, out_last}));

  // Only a wider input unpacks
  if (InBytesLog <= OutBytesLog) begin : g_no_pack
    pack_only_select : assert property (@(posedge clk) disable iff (!rst_n)
        !(step && hit && cur.pack));
  end

  in_held_while_unpacking : assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready && !flush |=> in_valid || flush);
  // verilog_format: on
`endif

endmodule

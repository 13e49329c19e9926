// Write data width converter
//
// The address fields of each write burst wait in a short queue in AW order,
// and a beat walker steps through the W beats of the head burst. A beat wider
// than the output is split into output beats that each take one chunk of it,
// and a narrower beat is repeated across the output bus with its strobes only
// on the chunk of its address. The narrower beats of a packed burst are
// merged by address into one output beat until it is full or the burst ends.
// A flush empties the queue, drops input beats and forgets a partly merged
// beat. With InReg set an input beat is taken into a register first, so that
// its source never sees part of a beat go out untaken.
module gx_conv_wconv #(
  parameter int unsigned InBytesLog = 3,
  parameter int unsigned OutBytesLog = 5,
  parameter int unsigned Depth = 4,
  parameter bit InReg = 1'b0,
  localparam int unsigned InWidth = 8 << InBytesLog,
  localparam int unsigned OutWidth = 8 << OutBytesLog
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  flush,
  // bursts in AW order
  input  logic                  info_valid,
  output logic                  info_ready,
  input  logic [          11:0] info_addr,
  input  logic [           7:0] info_len,
  input  logic [           2:0] info_size,
  input  logic [           1:0] info_burst,
  input  logic                  info_pack,
  // input beats
  input  logic                  in_valid,
  output logic                  in_ready,
  input  logic [   InWidth-1:0] in_data,
  input  logic [ InWidth/8-1:0] in_strb,
  // output beats
  output logic                  out_valid,
  input  logic                  out_ready,
  output logic [  OutWidth-1:0] out_data,
  output logic [OutWidth/8-1:0] out_strb,
  output logic                  out_last
);

  localparam int unsigned NarrowLog = (InBytesLog < OutBytesLog) ? InBytesLog : OutBytesLog;
  localparam int unsigned WideLog = (InBytesLog < OutBytesLog) ? OutBytesLog : InBytesLog;
  localparam int unsigned ChunkWidth = (WideLog > NarrowLog) ? WideLog - NarrowLog : 1;
  localparam int unsigned PtrWidth = $clog2(Depth);

  if (Depth != (1 << PtrWidth) || Depth < 2) begin : g_depth_check
    $error("Depth %0d must be a power of two", Depth);
  end

  typedef struct packed {
    logic [11:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        pack;
  } info_t;

  // Burst queue
  info_t [   Depth-1:0] queue_q;
  logic  [PtrWidth-1:0] wr_ptr_q;
  logic  [PtrWidth-1:0] rd_ptr_q;
  logic  [  PtrWidth:0] count_q;
  logic                 push;
  logic                 pop;
  info_t                head;

  assign info_ready = count_q != (PtrWidth + 1)'(Depth);
  logic dropping;

  assign push = info_valid && info_ready && !dropping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (dropping) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q <= count_q + (PtrWidth + 1)'(push) - (PtrWidth + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) queue_q[wr_ptr_q] <= '{info_addr, info_len, info_size, info_burst, info_pack};
  end

  // The head burst sits in a register of its own, loaded from the push or from
  // the entry behind it on a pop, so that the walker and the input READY do not
  // wait for the queue's read select
  info_t head_q;
  logic  head_from_push;

  assign head_from_push = push && (count_q == '0 || (count_q == (PtrWidth + 1)'(1) && pop));
  assign head           = head_q;

  always_ff @(posedge clk) begin
    if (head_from_push) head_q <= '{info_addr, info_len, info_size, info_burst, info_pack};
    else if (pop) head_q <= queue_q[rd_ptr_q+1'b1];
  end

  // Walker over the head burst
  logic                  active_q;
  logic [          11:0] addr_q;
  logic [           7:0] left_q;
  logic [          11:0] cur_addr;
  logic [           7:0] cur_left;
  logic [ChunkWidth-1:0] chunk;
  logic                  beat_end;
  logic                  burst_end;
  logic [          11:0] next_addr;
  logic [           7:0] next_left;
  logic                  have_burst;
  logic                  step;
  logic                  wide_end;
  logic                  out_full;

  assign have_burst = count_q != '0;
  assign cur_addr   = active_q ? addr_q : head.addr;
  assign cur_left   = active_q ? left_q : head.len;

  gx_conv_walk #(
    .NarrowLog(NarrowLog),
    .WideLog  (WideLog)
  ) u_walk (
    .addr     (cur_addr),
    .start    (head.addr),
    .size     (head.size),
    .burst    (head.burst),
    .wrap_len (head.len[3:0]),
    .left     (cur_left),
    .pack     (head.pack),
    .chunk    (chunk),
    .beat_end (beat_end),
    .burst_end(burst_end),
    .next_addr(next_addr),
    .next_left(next_left),
    .wide_end (wide_end)
  );

  // Input beat, straight or from a register
  logic                 beat_valid;
  logic [  InWidth-1:0] beat_data;
  logic [InWidth/8-1:0] beat_strb;
  logic                 beat_take;

  if (InReg) begin : g_in_reg
    logic                 reg_valid_q;
    logic [  InWidth-1:0] reg_data_q;
    logic [InWidth/8-1:0] reg_strb_q;
    logic                 load;

    assign in_ready = !reg_valid_q || beat_take;
    assign load     = in_valid && in_ready && !dropping;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) reg_valid_q <= 1'b0;
      else if (load) reg_valid_q <= 1'b1;
      else if (beat_take) reg_valid_q <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (load) begin
        reg_data_q <= in_data;
        reg_strb_q <= in_strb;
      end
    end

    assign beat_valid = reg_valid_q;
    assign beat_data  = reg_data_q;
    assign beat_strb  = reg_strb_q;
  end else begin : g_in_direct
    assign in_ready   = beat_take;
    assign beat_valid = in_valid;
    assign beat_data  = in_data;
    assign beat_strb  = in_strb;
  end

  // A beat merged into a packed output beat that is not yet full steps
  // without an output handshake
  assign dropping  = flush;
  assign out_valid = beat_valid && have_burst && !dropping && out_full;
  assign step      = beat_valid && have_burst && !dropping && (out_ready || !out_full);
  assign beat_take = dropping || (step && beat_end);
  assign pop       = step && burst_end;
  assign out_last  = burst_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      addr_q   <= '0;
      left_q   <= '0;
    end else if (dropping) begin
      active_q <= 1'b0;
    end else if (step) begin
      active_q <= !burst_end;
      addr_q   <= next_addr;
      left_q   <= next_left;
    end
  end

  // Data lanes
  if (InBytesLog > OutBytesLog) begin : g_split
    logic unused_wide_end;
    assign unused_wide_end = wide_end;
    assign out_full = 1'b1;
    assign out_data = beat_data[chunk*OutWidth+:OutWidth];
    assign out_strb = beat_strb[chunk*(OutWidth/8)+:OutWidth/8];
  end else if (InBytesLog < OutBytesLog) begin : g_spread
    logic [  OutWidth-1:0] spread_data;
    logic [OutWidth/8-1:0] spread_strb;
    logic [  OutWidth-1:0] merged_q;
    logic [OutWidth/8-1:0] merged_strb_q;

    assign out_full    = wide_end;
    assign spread_data = {(OutWidth / InWidth) {beat_data}};

    always_comb begin
      spread_strb = '0;
      spread_strb[chunk*(InWidth/8)+:InWidth/8] = beat_strb;
    end

    // Bytes merged earlier keep their lanes unless this beat writes them too
    always_comb begin
      out_strb = merged_strb_q | spread_strb;
      for (int lane = 0; lane < OutWidth / 8; lane++) begin
        out_data[lane*8+:8] = (merged_strb_q[lane] && !spread_strb[lane]) ?
            merged_q[lane*8+:8] : spread_data[lane*8+:8];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) merged_strb_q <= '0;
      else if (dropping || (step && out_full)) merged_strb_q <= '0;
      else if (step) merged_strb_q <= out_strb;
    end

    always_ff @(posedge clk) begin
      if (step && !out_full) merged_q <= out_data;
    end

`ifndef SYNTHESIS
    // Each output beat is rebuilt chunk by chunk from the input beats stepped
    // into it. A chunk that no beat stepped into must have strobe zero, and a
    // strobed byte must hold the last data written to it.
    localparam int unsigned Parts = OutWidth / InWidth;

    logic [Parts-1:0][InWidth/8-1:0] seen_strb_q;
    logic [Parts-1:0][  InWidth-1:0] seen_data_q;
    logic [Parts-1:0][InWidth/8-1:0] expect_strb;
    logic [Parts-1:0][  InWidth-1:0] expect_data;
    logic                            data_match;

    always_comb begin
      expect_strb = seen_strb_q;
      expect_data = seen_data_q;
      expect_strb[chunk] = seen_strb_q[chunk] | beat_strb;
      for (int byte_index = 0; byte_index < InWidth / 8; byte_index++) begin
        if (beat_strb[byte_index]) begin
          expect_data[chunk][byte_index*8+:8] = beat_data[byte_index*8+:8];
        end
      end
      data_match = 1'b1;
      for (int lane = 0; lane < OutWidth / 8; lane++) begin
        if (expect_strb[lane/(InWidth/8)][lane%(InWidth/8)] &&
            out_data[lane*8+:8] != expect_data[lane/(InWidth/8)][(lane%(InWidth/8))*8+:8]) begin
          data_match = 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) seen_strb_q <= '0;
      else if (dropping || (step && out_full)) seen_strb_q <= '0;
      else if (step) seen_strb_q <= expect_strb;
    end

    always_ff @(posedge clk) begin
      if (step) seen_data_q <= expect_data;
    end

    // verilog_format: off
    packed_strobes_match : assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> out_strb == expect_strb && data_match);
    // verilog_format: on
`endif
  end else begin : g_pass
    logic unused_chunk;
    assign unused_chunk = ^{chunk, wide_end};
    assign out_full     = 1'b1;
    assign out_data     = beat_data;
    assign out_strb     = beat_strb;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  queue_within_depth : assert property (@(posedge clk) disable iff (!rst_n)
      count_q <= (PtrWidth + 1)'(Depth));

  queue_pointers_agree : assert property (@(posedge clk) disable iff (!rst_n)
      wr_ptr_q - rd_ptr_q == count_q[PtrWidth-1:0]);

  out_valid_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid || flush);

  out_payload_stable : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=>
      ($stable(out_data) && $stable(out_strb) && $stable(out_last)) || flush);

  // Only a narrower input packs, and the burst queue never pops mid-beat
  if (InBytesLog >= OutBytesLog) begin : g_no_pack
    pack_only_spread : assert property (@(posedge clk) disable iff (!rst_n)
        !(have_burst && head.pack));
  end

  pop_on_output : assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> out_valid && out_ready);

  head_matches_queue : assert property (@(posedge clk) disable iff (!rst_n)
      have_burst |-> head_q == queue_q[rd_ptr_q]);
  // verilog_format: on
`endif

endmodule

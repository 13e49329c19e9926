// Packet streams of the initiator, index 0 critical and 1 bulk
//
// Each stream presents its flit from an output register. A bulk read head is
// loaded in the cycle of its grant and a critical one once the regulator has
// paid it, a write head once the first two beats of its piece are fetched and
// it is paid, and the data flits follow from a three-entry queue behind the
// staging RAM. Which packet a stream may start is decided before the read's
// grant is known, which comes late from the reorder buffer, so the grant only
// sets the valid and framing bits. Both streams share the RAM read port. A stream that is sending
// a packet and runs low on fetched beats reads first, so neither stream
// bubbles as long as the local link takes one flit per cycle in total.
module gx_init_inject
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  localparam int unsigned NumSlots = Cfg.InitWrStageSlots,
  localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                                                clk,
  input  logic                                                rst_n,
  input  logic         [TimestampWidth-1:0]                   timestamp,
  // read heads
  input  logic         [               1:0]                   read_valid,
  input  logic         [               1:0]                   read_want,
  input  gx_head_t     [               1:0]                   read_head,
  output logic         [               1:0]                   read_taken,
  output logic         [               1:0]                   stream_ok,
  // staged write pieces and their regulator release
  input  logic         [               1:0]                   staged_valid,
  input  logic         [               1:0]                   staged_paid,
  input  gx_head_t     [               1:0]                   staged_head,
  input  logic         [               1:0][   SlotWidth-1:0] staged_slot,
  output logic         [               1:0]                   staged_pop,
  // staging RAM read port
  output logic                                                ram_rd_en,
  output logic         [     SlotWidth-1:0]                   ram_rd_addr,
  input  logic         [  PayloadWidth-1:0]                   ram_rd_data,
  // packet streams
  output logic         [               1:0]                   inj_valid,
  output gx_flit_ctl_t [               1:0]                   inj_ctl,
  output logic         [               1:0][PayloadWidth-1:0] inj_payload,
  input  logic         [               1:0]                   inj_ready
);

  localparam int unsigned LeftWidth = $clog2(MaxPacketBeats + 1);
  localparam int unsigned QueueDepth = 3;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [LeftWidth-1:0] left_t;
  typedef logic [PayloadWidth-1:0] payload_t;

  // Output registers
  logic     [1:0]      out_valid_q;
  logic     [1:0]      out_head_q;
  logic     [1:0]      out_tail_q;
  payload_t [1:0]      out_payload_q;
  left_t    [1:0]      pkt_left_q;

  // Fetch state
  slot_t    [1:0]      fetch_slot_q;
  left_t    [1:0]      fetch_left_q;
  logic     [1:0]      head_fetched_q;
  logic     [1:0]      last_read_q;
  logic     [1:0]      refused_q;
  logic                inflight_q;
  logic                owner_q;

  logic     [1:0]      out_free;
  logic     [1:0]      boundary;
  logic     [1:0]      refill;
  logic     [1:0]      ram_here;
  logic     [1:0][1:0] queue_count;
  logic     [1:0][2:0] occupancy;
  logic     [1:0]      queue_valid;
  logic     [1:0]      queue_full;
  payload_t [1:0]      queue_front;
  logic     [1:0]      queue_push;
  logic     [1:0]      queue_pop;
  payload_t [1:0]      data_flit;
  logic     [1:0]      write_ready;
  logic     [1:0]      read_go;
  logic     [1:0]      write_go;
  logic     [1:0]      fetch_start;
  logic     [1:0]      fetch_want;
  logic     [1:0]      urgent;
  logic                pick;
  gx_head_t [1:0]      write_head;
  gx_head_t [1:0]      stamped_read;

  for (genvar c = 0; c < 2; c++) begin : g_stream
    assign out_free[c]   = !out_valid_q[c] || inj_ready[c];
    assign boundary[c]   = out_free[c] && pkt_left_q[c] == '0;
    assign refill[c]     = out_free[c] && pkt_left_q[c] != '0;
    assign ram_here[c]   = inflight_q && owner_q == c[0];
    assign occupancy[c]  = 3'(queue_count[c]) + 3'(ram_here[c]);

    // Fetched data, straight from the RAM when the queue is empty
    assign queue_pop[c]  = refill[c] && queue_valid[c];
    assign queue_push[c] = ram_here[c] && !(refill[c] && !queue_valid[c]);
    assign data_flit[c]  = queue_valid[c] ? queue_front[c] : ram_rd_data;

    gx_fifo #(
      .Depth(QueueDepth),
      .Width(PayloadWidth)
    ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push[c]),
      .push_data(ram_rd_data),
      .pop      (queue_pop[c]),
      .valid    (queue_valid[c]),
      .front    (queue_front[c]),
      .full     (queue_full[c]),
      .count    (queue_count[c])
    );

    // Packet choice at a boundary, alternating between reads and writes. A
    // write yields to any read that wants the stream, granted or not, so that
    // the reorder buffer's ready stays out of the choice. A read refused in
    // one cycle gives a waiting write the next, so a write loses at most a
    // cycle to it.
    assign write_ready[c] = staged_valid[c] && staged_paid[c] && head_fetched_q[c] &&
        (occupancy[c] >= 3'd2 || fetch_left_q[c] == '0);
    assign stream_ok[c] = boundary[c] && (!write_ready[c] || (!last_read_q[c] && !refused_q[c]));
    assign read_go[c] = read_valid[c];
    assign read_taken[c] = read_go[c];
    assign write_go[c] = boundary[c] && write_ready[c] && !(read_want[c] && stream_ok[c]);
    assign staged_pop[c] = write_go[c];

    always_comb begin
      write_head[c]             = staged_head[c];
      write_head[c].timestamp   = timestamp + 1'b1;
      stamped_read[c]           = read_head[c];
      stamped_read[c].timestamp = timestamp + 1'b1;
    end

    // Fetch requests, the next packet starting with the last read of the one before
    assign fetch_start[c] = staged_valid[c] && !head_fetched_q[c] &&
        (fetch_left_q[c] == '0 || (fetch_left_q[c] == left_t'(1) && ram_rd_en && pick == c[0]));
    assign fetch_want[c] = fetch_left_q[c] != '0 && occupancy[c] < 3'(QueueDepth);
    assign urgent[c] = !head_fetched_q[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[c]    <= 1'b0;
        out_head_q[c]     <= 1'b0;
        out_tail_q[c]     <= 1'b0;
        pkt_left_q[c]     <= '0;
        fetch_slot_q[c]   <= '0;
        fetch_left_q[c]   <= '0;
        head_fetched_q[c] <= 1'b0;
        last_read_q[c]    <= 1'b0;
        refused_q[c]      <= 1'b0;
      end else begin
        refused_q[c] <= stream_ok[c] && read_want[c] && !read_valid[c];
        if (read_go[c]) begin
          out_valid_q[c] <= 1'b1;
          out_head_q[c]  <= 1'b1;
          out_tail_q[c]  <= 1'b1;
          pkt_left_q[c]  <= '0;
          last_read_q[c] <= 1'b1;
        end else if (write_go[c]) begin
          out_valid_q[c] <= 1'b1;
          out_head_q[c]  <= 1'b1;
          out_tail_q[c]  <= 1'b0;
          pkt_left_q[c]  <= left_t'(staged_head[c].beats_m1) + 1'b1;
          last_read_q[c] <= 1'b0;
        end else if (refill[c]) begin
          out_valid_q[c] <= 1'b1;
          out_head_q[c]  <= 1'b0;
          out_tail_q[c]  <= pkt_left_q[c] == left_t'(1);
          pkt_left_q[c]  <= pkt_left_q[c] - 1'b1;
        end else if (inj_ready[c]) begin
          out_valid_q[c] <= 1'b0;
        end

        if (write_go[c]) head_fetched_q[c] <= 1'b0;
        if (fetch_start[c]) begin
          head_fetched_q[c] <= 1'b1;
          fetch_slot_q[c]   <= staged_slot[c];
          fetch_left_q[c]   <= left_t'(staged_head[c].beats_m1) + 1'b1;
        end else if (ram_rd_en && pick == c[0]) begin
          fetch_slot_q[c] <= fetch_slot_q[c] + 1'b1;
          fetch_left_q[c] <= fetch_left_q[c] - 1'b1;
        end
      end
    end

    // At a boundary the register takes the read head unless the write goes,
    // and it is only marked valid if the read is granted
    always_ff @(posedge clk) begin
      if (boundary[c]) begin
        out_payload_q[c] <= write_go[c] ? payload_t'(write_head[c]) : payload_t'(stamped_read[c]);
      end else if (refill[c]) begin
        out_payload_q[c] <= data_flit[c];
      end
    end

    assign inj_valid[c]     = out_valid_q[c];
    assign inj_ctl[c].valid = out_valid_q[c];
    assign inj_ctl[c].vc    = (c == 0) ? VcReqCrit : VcReqBulk;
    assign inj_ctl[c].head  = out_head_q[c];
    assign inj_ctl[c].tail  = out_tail_q[c];
    assign inj_payload[c]   = out_payload_q[c];
  end

  // Shared RAM read, a stream sending its packet first, then the emptier one
  always_comb begin
    if (fetch_want[0] && fetch_want[1]) begin
      if (urgent[0] != urgent[1]) pick = urgent[1];
      else pick = occupancy[1] < occupancy[0];
    end else begin
      pick = !fetch_want[0];
    end
  end

  assign ram_rd_en   = |fetch_want;
  assign ram_rd_addr = fetch_slot_q[pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
      owner_q    <= 1'b0;
    end else begin
      inflight_q <= ram_rd_en;
      if (ram_rd_en) owner_q <= pick;
    end
  end

  logic unused_full;
  assign unused_full = ^queue_full;

`ifndef SYNTHESIS
  for (genvar c = 0; c < 2; c++) begin : g_check
    inj_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n) inj_valid[c] && !inj_ready[c] |=>
        inj_valid[c]);

    inj_flit_stable :
    assert property (@(posedge clk) disable iff (!rst_n) inj_valid[c] && !inj_ready[c] |=> $stable(
      {inj_ctl[c], inj_payload[c]}
    ));

    no_bubble_in_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        inj_valid[c] && inj_ready[c] && !inj_ctl[c].tail |=> inj_valid[c] && !inj_ctl[c].head);

    head_after_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        inj_valid[c] && inj_ready[c] && inj_ctl[c].tail |=> !inj_valid[c] || inj_ctl[c].head);

    refill_has_data :
    assert property (@(posedge clk) disable iff (!rst_n) refill[c] |-> queue_valid[c] || ram_here[c]);

    paid_write_only :
    assert property (@(posedge clk) disable iff (!rst_n) write_go[c] |-> staged_paid[c]);

    read_announced :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[c] |-> read_want[c] && stream_ok[c] && !write_go[c]);

    write_after_refusal :
    assert property (@(posedge clk) disable iff (!rst_n)
        refused_q[c] && boundary[c] && write_ready[c] |-> write_go[c]);

    occupancy_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy[c] <= 3'(QueueDepth));

    fetch_within_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_left_q[c] <= left_t'(MaxPacketBeats) && pkt_left_q[c] <= left_t'(MaxPacketBeats));
  end

  one_flit_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(inj_valid[0] && inj_ready[0] && inj_valid[1] && inj_ready[1]));
`endif

endmodule

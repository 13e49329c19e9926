// Response packet stream of one class, from the staging RAM to the local link
//
// A head waits in its register while the data of its packet is prefetched from
// the staging ring into a three-flit FIFO, and is presented once the first two
// data flits are there or in flight. The packet then follows the head without a
// bubble as long as every flit sent is replaced by a read in the next cycle, and
// the next packet's head can follow this tail at once.
module gx_tgt_stream
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter gx_vc_t Vc = VcRespBulk,
  parameter int unsigned Slots = 16,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned WordWidth = Cfg.FlitWidth + 2,
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1,
  localparam int unsigned BeatsWidth = $clog2(MaxPacketBeats + 1)
) (
  input  logic                            clk,
  input  logic                            rst_n,
  // next packet
  output logic                            head_free,
  input  logic                            head_load,
  input  gx_head_t                        head_flit,
  input  logic         [  BeatsWidth-1:0] head_beats,
  input  logic         [   SlotWidth-1:0] head_slot,
  input  logic         [TimestampWidth-1:0] timestamp,
  // staging RAM reads, data in the cycle after the grant
  output logic                            rd_req,
  output logic                            rd_urgent,
  output logic         [   SlotWidth-1:0] rd_slot,
  input  logic                            rd_grant,
  input  logic         [   WordWidth-1:0] rd_data,
  // packet stream
  output logic                            inj_valid,
  output gx_flit_ctl_t                    inj_ctl,
  output logic         [PayloadWidth-1:0] inj_payload,
  input  logic                            inj_ready
);

  localparam int unsigned PrefetchDepth = 3;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BeatsWidth-1:0] beats_t;

  // Head register
  logic                     head_valid_q;
  logic                     head_started_q;
  gx_head_t                 head_q;
  beats_t                   head_beats_q;
  slot_t                    head_slot_q;

  // Reads of the packet being prefetched
  beats_t                   read_left_q;
  slot_t                    read_slot_q;
  logic                     read_inflight_q;

  // Packet being presented
  beats_t                   data_left_q;

  // Prefetch FIFO
  logic                     fifo_pop;
  logic     [WordWidth-1:0] fifo_front;
  logic                     fifo_not_empty;
  logic                     fifo_full;
  logic     [          1:0] fifo_count;
  logic                     head_ready;
  logic                     head_pop;
  logic                     start;

  gx_fifo #(
    .Depth(PrefetchDepth),
    .Width(WordWidth)
  ) u_prefetch (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (read_inflight_q),
    .push_data(rd_data),
    .pop      (fifo_pop),
    .front    (fifo_front),
    .valid(fifo_not_empty),
    .full     (fifo_full),
    .count    (fifo_count)
  );

  // The next packet's reads start beside the last read of the one before, so that its
  // first flits land right behind that packet's tail
  assign head_free = !head_valid_q;
  assign start     = head_valid_q && !head_started_q &&
      (read_left_q == '0 || (read_left_q == beats_t'(1) && rd_grant));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q   <= 1'b0;
      head_started_q <= 1'b0;
      head_q         <= '0;
      head_beats_q   <= '0;
      head_slot_q    <= '0;
    end else begin
      if (head_load) begin
        head_valid_q   <= 1'b1;
        head_started_q <= 1'b0;
        head_q         <= head_flit;
        head_beats_q   <= head_beats;
        head_slot_q    <= head_slot;
      end else begin
        if (head_pop) head_valid_q <= 1'b0;
        if (start) head_started_q <= 1'b1;
      end
    end
  end

  // Reads
  assign rd_req    = read_left_q != '0 && 32'(fifo_count) + 32'(read_inflight_q) < PrefetchDepth;
  assign rd_urgent = data_left_q != '0;
  assign rd_slot   = read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_left_q     <= '0;
      read_slot_q     <= '0;
      read_inflight_q <= 1'b0;
    end else begin
      read_inflight_q <= rd_grant;
      if (start) begin
        read_left_q <= head_beats_q;
        read_slot_q <= head_slot_q;
      end else if (rd_grant) begin
        read_left_q <= read_left_q - 1'b1;
        read_slot_q <= (read_slot_q == slot_t'(Slots - 1)) ? '0 : read_slot_q + 1'b1;
      end
    end
  end

  // The head is stamped in the cycle it is first presented, which is when its
  // packet is ready to inject, and keeps that stamp until it is taken
  logic                      head_shown_q;
  logic [TimestampWidth-1:0] stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_shown_q <= 1'b0;
      stamp_q      <= '0;
    end else begin
      head_shown_q <= head_ready && !inj_ready && data_left_q == '0;
      if (head_ready && !head_shown_q) stamp_q <= timestamp;
    end
  end

  gx_head_t head_out;

  always_comb begin
    head_out           = head_q;
    head_out.timestamp = head_shown_q ? stamp_q : timestamp;
  end

  // Presentation, a read in flight counting as there because it lands in the next cycle
  assign head_ready = head_valid_q && head_started_q &&
      (32'(fifo_count) + 32'(read_inflight_q) >= ((head_beats_q > 2) ? 2 : 32'(head_beats_q)));
  assign head_pop = data_left_q == '0 && head_ready && inj_ready;
  assign fifo_pop = data_left_q != '0 && fifo_not_empty && inj_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_left_q <= '0;
    end else if (head_pop) begin
      data_left_q <= head_beats_q;
    end else if (fifo_pop) begin
      data_left_q <= data_left_q - 1'b1;
    end
  end

  // The valid bit that the local link arbitrates on comes from a register,
  // computed from the next state of the head, the FIFO and the packet
  logic     inj_valid_q;
  logic     show_now;
  logic     head_valid_next;
  logic     head_started_next;
  beats_t   head_beats_next;
  beats_t   data_left_next;
  logic [2:0] fifo_count_next;
  logic     head_ready_next;

  always_comb begin
    head_valid_next   = head_load || (head_valid_q && !head_pop);
    head_started_next = !head_load && (head_started_q || start);
    head_beats_next   = head_load ? head_beats : head_beats_q;
    if (head_pop) data_left_next = head_beats_q;
    else if (fifo_pop) data_left_next = data_left_q - 1'b1;
    else data_left_next = data_left_q;
    fifo_count_next = 3'(fifo_count) + 3'(read_inflight_q) - 3'(fifo_pop);
    head_ready_next = head_valid_next && head_started_next &&
        (32'(fifo_count_next) + 32'(rd_grant) >=
         ((head_beats_next > 2) ? 2 : 32'(head_beats_next)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inj_valid_q <= 1'b0;
    else inj_valid_q <= (data_left_next != '0) ? fifo_count_next != '0 : head_ready_next;
  end

  assign show_now = (data_left_q != '0) ? fifo_not_empty : head_ready;

  always_comb begin
    inj_ctl     = '0;
    inj_ctl.vc  = Vc;
    inj_payload = '0;
    inj_valid   = inj_valid_q;
    if (data_left_q != '0) begin
      inj_ctl.tail                   = data_left_q == beats_t'(1);
      inj_payload[Cfg.FlitWidth-1:0] = fifo_front[Cfg.FlitWidth-1:0];
      inj_payload[Cfg.FlitWidth+:2]  = fifo_front[Cfg.FlitWidth+:2];
    end else begin
      inj_ctl.head               = 1'b1;
      inj_ctl.tail               = head_beats_q == '0;
      inj_payload[HeadWidth-1:0] = head_out;
    end
    inj_ctl.valid = inj_valid;
  end

  logic unused_full;
  assign unused_full = fifo_full;

`ifndef SYNTHESIS
  a_valid_register :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid_q == show_now);
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) head_load |-> head_free);
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_req);
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) data_left_q != '0 |-> inj_valid);
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid && !inj_ready |=> inj_valid);
  a_flit_stable :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid && !inj_ready |=> $stable(
      inj_ctl
  ) && $stable(
      inj_payload
  ));
  a_beats_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_load |-> head_beats <= beats_t'(MaxPacketBeats));
`endif

endmodule

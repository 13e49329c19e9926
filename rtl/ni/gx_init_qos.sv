// QoS regulator of one initiator
//
// AxQOS is compared with the threshold to pick the class of each new burst.
// The next piece of the held critical read burst, and the critical write piece
// at the front of the critical staged queue, wait until a token bucket in
// 1/1024 flit pays their charge, so bulk packets behind them carry on. One
// waiting piece is released per cycle, reads and writes taking turns when both
// wait, and a zero rate releases them without metering.
module gx_init_qos
  import gx_pkg::*;
#(
  localparam int unsigned ThreshWidth = 4,
  localparam int unsigned RateWidth   = 11,
  localparam int unsigned DepthWidth  = 10
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // settings
  input  logic     [ThreshWidth-1:0] qos_thresh,
  input  logic     [  RateWidth-1:0] qos_rate,
  input  logic     [ DepthWidth-1:0] qos_depth,
  // class of the AR and AW now presented
  input  logic     [            3:0] ar_qos,
  input  logic     [            3:0] aw_qos,
  output logic                       ar_crit,
  output logic                       aw_crit,
  // next piece of the held critical read burst
  input  logic                       read_valid,
  input  logic     [            3:0] read_beats_m1,
  output logic                       read_paid,
  input  logic                       read_pop,
  // critical write piece at the front of the staged queue
  input  logic                       write_valid,
  input  gx_head_t                   write_head,
  output logic                       write_paid,
  input  logic                       write_pop
);

  localparam int unsigned FracWidth = 10;
  localparam int unsigned ChargeWidth = 5;
  localparam int unsigned LevelWidth = DepthWidth + 1;
  localparam logic [DepthWidth-1:0] MinDepth = DepthWidth'(MaxPacketBeats + 2);
  localparam logic [RateWidth-1:0] FullRate = RateWidth'(1 << FracWidth);

  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [ChargeWidth-1:0] charge_t;

  // Class of new bursts
  logic metered;

  assign metered = qos_rate != '0;
  assign ar_crit = metered && ar_qos >= qos_thresh;
  assign aw_crit = metered && aw_qos >= qos_thresh;

  // Settings as used by the bucket
  logic [DepthWidth-1:0] size;
  logic [ RateWidth-1:0] gain;

  assign size = (qos_depth < MinDepth) ? MinDepth : qos_depth;
  assign gain = (qos_rate > FullRate) ? FullRate : qos_rate;

  // Choice of the waiting packet, reads and writes taking turns
  logic    read_paid_q;
  logic    write_paid_q;
  logic    write_turn_q;
  logic    read_wait;
  logic    write_wait;
  logic    pick_write;
  charge_t read_charge;
  charge_t write_charge;
  charge_t charge;
  logic    read_afford;
  logic    write_afford;
  logic    read_pay;
  logic    pay;
  logic    take;

  assign read_wait = read_valid && !read_paid_q;
  assign write_wait = write_valid && !write_paid_q;
  assign pick_write = write_wait && (!read_wait || write_turn_q);
  assign read_charge = charge_t'(read_beats_m1) + charge_t'(3);
  assign write_charge = charge_t'(write_head.beats_m1) + charge_t'(3);
  assign charge = pick_write ? write_charge : read_charge;

  // Bucket level, whole flits and 1/1024 flit
  level_t                      whole_q;
  logic   [     FracWidth-1:0] frac_q;
  logic   [       FracWidth:0] frac_sum;
  logic                        carry;
  level_t                      kept;
  level_t                      spent;
  level_t                      whole_next;
  logic                        cap;
  logic   [MaxPacketBeats-1:0] afford_q;

  // The level is compared with every charge a cycle ahead, and each front's
  // beats only pick a result. The read's decision is kept apart from the
  // write's, whose beats come through the staged queue's read multiplexer,
  // because the read path's reservation request waits for it.
  assign read_afford = !metered || afford_q[read_beats_m1];
  assign write_afford = !metered || afford_q[write_head.beats_m1];
  assign read_pay = read_wait && !pick_write && read_afford;
  assign pay = pick_write ? write_afford : read_pay;
  assign take = pay && metered;

  // The kept and spent sums run side by side so that only the final mux waits
  // for the pay decision.
  assign frac_sum = {1'b0, frac_q} + {1'b0, gain[FracWidth-1:0]};
  assign carry = frac_sum[FracWidth] || gain[FracWidth];
  assign kept = whole_q + level_t'(carry);
  assign spent = whole_q - level_t'(charge) + level_t'(carry);
  assign whole_next = take ? spent : kept;
  assign cap = whole_next >= level_t'(size);

  // The size is at least the largest charge, so a capped level affords every one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      afford_q <= '1;
    end else begin
      for (int beats_m1 = 0; beats_m1 < MaxPacketBeats; beats_m1++) begin
        afford_q[beats_m1] <= cap || whole_next >= level_t'(beats_m1 + 3);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_q <= level_t'(MinDepth);
      frac_q  <= '0;
    end else if (cap) begin
      whole_q <= level_t'(size);
      frac_q  <= '0;
    end else begin
      whole_q <= whole_next;
      frac_q  <= frac_sum[FracWidth-1:0];
    end
  end

  // Paid fronts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_paid_q  <= 1'b0;
      write_paid_q <= 1'b0;
      write_turn_q <= 1'b0;
    end else begin
      if (read_pop) read_paid_q <= 1'b0;
      else if (read_pay) read_paid_q <= 1'b1;
      if (write_pop) write_paid_q <= 1'b0;
      else if (pay && pick_write) write_paid_q <= 1'b1;
      if (pay) write_turn_q <= !pick_write;
    end
  end

  // A front may leave in the cycle it is paid
  assign read_paid  = read_paid_q || read_pay;
  assign write_paid = write_paid_q || (pay && pick_write);

`ifndef SYNTHESIS
  // Bucket rule in 1/1024 flit, min(L - c + g, S) in every cycle
  localparam int unsigned FineWidth = LevelWidth + FracWidth + 1;

  typedef logic [FineWidth-1:0] fine_t;

  function automatic logic [MaxPacketBeats-1:0] afford_of(level_t level);
    logic [MaxPacketBeats-1:0] result;
    for (int beats_m1 = 0; beats_m1 < MaxPacketBeats; beats_m1++) begin
      result[beats_m1] = level >= level_t'(beats_m1 + 3);
    end
    return result;
  endfunction

  fine_t level_fine;
  fine_t size_fine;
  fine_t expected_fine;
  fine_t expected_q;
  logic  expected_valid_q;

  assign level_fine = fine_t'({whole_q, frac_q});
  assign size_fine  = fine_t'(size) << FracWidth;

  always_comb begin
    expected_fine = level_fine + fine_t'(gain) - (take ? fine_t'(charge) << FracWidth : '0);
    if (expected_fine > size_fine) expected_fine = size_fine;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= 1'b0;
      expected_q       <= '0;
    end else begin
      expected_valid_q <= 1'b1;
      expected_q       <= expected_fine;
    end
  end

  // verilog_format: off
  afford_follows_level : assert property (@(posedge clk) disable iff (!rst_n)
    afford_q == afford_of(whole_q));

  level_follows_rule : assert property (@(posedge clk) disable iff (!rst_n)
    expected_valid_q |-> level_fine == expected_q);

  level_within_size : assert property (@(posedge clk) disable iff (!rst_n)
    level_fine <= size_fine || $changed(size));

  paid_only_with_tokens : assert property (@(posedge clk) disable iff (!rst_n)
    pay && metered |-> level_fine >= fine_t'(charge) << FracWidth);

  released_only_when_paid : assert property (@(posedge clk) disable iff (!rst_n)
    (read_pop && !read_paid_q) || (write_pop && !write_paid_q) |-> pay);

  charge_within_size : assert property (@(posedge clk) disable iff (!rst_n)
    pay |-> charge >= charge_t'(3) && charge <= charge_t'(MaxPacketBeats + 2));

  waiting_read_stable : assert property (@(posedge clk) disable iff (!rst_n)
    read_valid && !read_pop |=> read_valid && $stable(read_beats_m1));

  waiting_write_stable : assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_pop |=> write_valid && $stable(write_head));
  // verilog_format: on

  write_critical :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_head.crit);

  read_pop_paid :
  assert property (@(posedge clk) disable iff (!rst_n) read_pop |-> read_valid && read_paid);

  write_pop_paid :
  assert property (@(posedge clk) disable iff (!rst_n) write_pop |-> write_valid && write_paid);

  paid_read_kept :
  assert property (@(posedge clk) disable iff (!rst_n) read_paid && !read_pop |=> read_paid);

  paid_write_kept :
  assert property (@(posedge clk) disable iff (!rst_n) write_paid && !write_pop |=> write_paid);
`endif

endmodule

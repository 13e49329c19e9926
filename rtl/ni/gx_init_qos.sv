// QoS regulator of one initiator
//
// AxQOS is compared with the threshold to pick the class of each new burst.
// The next piece of the held critical read burst, and the critical write piece
// at the front of the critical staged queue, wait until a token bucket in
// 1/1024 flit pays their charge, so bulk packets behind them carry on. One
// waiting piece is released per cycle, reads and writes taking turns when both
// wait, and a zero rate releases them without metering. A mapped critical AR
// at the port pays in its handshake cycle when nothing else waits, so that it
// can leave at once.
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
  // mapped critical AR at the port, its first piece cut for both decode answers
  input  logic                       port_valid,
  input  logic                       port_fits,
  input  logic     [            3:0] port_fits_beats_m1,
  input  logic     [            3:0] port_wide_beats_m1,
  output logic                       port_open,
  output logic                       port_paid,
  input  logic                       port_pop,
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
  logic    port_afford;
  logic    port_pay;

  assign read_wait = read_valid && !read_paid_q;
  assign write_wait = write_valid && !write_paid_q;
  assign pick_write = write_wait && (!read_wait || write_turn_q);
  assign read_charge = charge_t'(read_beats_m1) + charge_t'(3);
  assign write_charge = charge_t'(write_head.beats_m1) + charge_t'(3);
  assign charge = pick_write ? write_charge : read_charge;

  // Bucket level, whole flits and 1/1024 flit, with the port read's payment
  // of the cycle before still to be taken
  level_t                       whole_q;
  logic    [     FracWidth-1:0] frac_q;
  level_t                       open_whole_q;
  logic    [     FracWidth-1:0] open_frac_q;
  logic                         debit_q;
  charge_t                      debit_charge_q;
  level_t                       source;
  logic    [     FracWidth-1:0] source_frac;
  charge_t                      taken;
  logic    [       FracWidth:0] frac_sum;
  logic                         carry;
  level_t                       base;
  level_t                       whole_next;
  logic                         cap;
  logic    [MaxPacketBeats-1:0] afford_next;
  logic    [MaxPacketBeats-1:0] afford_q;

  // The level is compared with every charge a cycle ahead, and each front's
  // beats only pick a result. The read's decision is kept apart from the
  // write's, whose beats come through the staged queue's read multiplexer,
  // because the read path's reservation request waits for it.
  assign read_afford = !metered || afford_q[read_beats_m1];
  assign write_afford = !metered || afford_q[write_head.beats_m1];
  assign read_pay = read_wait && !pick_write && read_afford;
  assign pay = pick_write ? write_afford : read_pay;
  assign take = pay && metered;

  // The port read pays only while no other critical piece waits, which keeps
  // acceptance order and the turn rule, and leaves one payer per cycle. Its
  // beats, decode and ID lookup come late, so the decision reaches only the
  // paid marks and the debit register, and the level takes the charge in the
  // next cycle. A port read is critical only while the rate is not zero, so
  // the rate compare stays off this path.
  assign port_open = !read_valid && !write_wait;
  assign port_afford = port_fits ? afford_q[port_fits_beats_m1] : afford_q[port_wide_beats_m1];
  assign port_pay = port_valid && port_open && port_afford;

  // A debit starts from the level of the cycle before without its cap.
  // Because the gain is never negative, capping once after the debit gives
  // the level that the bucket rule gives by capping in both cycles.
  assign source = debit_q ? open_whole_q : whole_q;
  assign source_frac = debit_q ? open_frac_q : frac_q;
  assign taken = debit_q ? debit_charge_q : charge;

  // The carry comes out of the fraction's adder behind the rate register, so
  // the cap and flags are formed for both values of it and the carry picks
  assign frac_sum = {1'b0, source_frac} + {1'b0, gain[FracWidth-1:0]};
  assign carry = frac_sum[FracWidth] || gain[FracWidth];
  assign base = (take || debit_q) ? source - level_t'(taken) : source;
  assign whole_next = carry ? base + 1'b1 : base;

  // The size is at least the largest charge, so a capped level affords every one
  assign cap = carry ? base >= level_t'(size) - 1'b1 : base >= level_t'(size);
  for (genvar beats_m1 = 0; beats_m1 < MaxPacketBeats; beats_m1++) begin : g_afford
    assign afford_next[beats_m1] = cap ||
        (carry ? base >= level_t'(beats_m1 + 2) : base >= level_t'(beats_m1 + 3));
  end

  // The flags of the cycle after a port payment do not count it yet, so they
  // are cleared and nothing takes tokens in that cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) afford_q <= '1;
    else afford_q <= port_pay ? '0 : afford_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_q      <= level_t'(MinDepth);
      frac_q       <= '0;
      open_whole_q <= level_t'(MinDepth);
      open_frac_q  <= '0;
    end else begin
      whole_q      <= cap ? level_t'(size) : whole_next;
      frac_q       <= cap ? '0 : frac_sum[FracWidth-1:0];
      open_whole_q <= whole_next;
      open_frac_q  <= frac_sum[FracWidth-1:0];
    end
  end

  // Port payment, taken from the level in the next cycle
  logic [3:0] port_beats_m1;

  assign port_beats_m1 = port_fits ? port_fits_beats_m1 : port_wide_beats_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debit_q        <= 1'b0;
      debit_charge_q <= '0;
    end else begin
      debit_q <= port_pay;
      debit_charge_q <= charge_t'(port_beats_m1) + charge_t'(3);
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
      else if (read_pay || (port_pay && !port_pop)) read_paid_q <= 1'b1;
      if (write_pop) write_paid_q <= 1'b0;
      else if (pay && pick_write) write_paid_q <= 1'b1;
      if (pay) write_turn_q <= !pick_write;
      else if (port_pay) write_turn_q <= 1'b1;
    end
  end

  // A front may leave in the cycle it is paid
  assign read_paid  = read_paid_q || read_pay;
  assign write_paid = write_paid_q || (pay && pick_write);
  assign port_paid  = port_pay;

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

  // Level at the start of the cycle with the port payment of the cycle
  // before taken
  fine_t level_fine;
  fine_t open_fine;
  fine_t size_fine;
  fine_t port_charge_fine;
  fine_t expected_fine;
  fine_t expected_q;
  logic  expected_valid_q;

  assign size_fine = fine_t'(size) << FracWidth;
  assign open_fine = fine_t'({open_whole_q, open_frac_q}) - (fine_t'(debit_charge_q) << FracWidth);

  always_comb begin
    level_fine = fine_t'({whole_q, frac_q});
    if (debit_q) level_fine = (open_fine > size_fine) ? size_fine : open_fine;
  end

  assign port_charge_fine = (fine_t'(port_beats_m1) + fine_t'(3)) << FracWidth;

  always_comb begin
    expected_fine = level_fine + fine_t'(gain) - (take ? fine_t'(charge) << FracWidth : '0) -
        (port_pay ? port_charge_fine : '0);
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
    afford_q == (debit_q ? '0 : afford_of(whole_q)));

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

  one_payer_per_cycle : assert property (@(posedge clk) disable iff (!rst_n)
    !(pay && port_pay));

  // Only a release without tokens follows a port payment
  none_paid_behind_port : assert property (@(posedge clk) disable iff (!rst_n)
    debit_q |-> !take && !port_pay);

  port_paid_only_with_tokens : assert property (@(posedge clk) disable iff (!rst_n)
    port_pay |-> level_fine >= port_charge_fine);

  port_pop_paid : assert property (@(posedge clk) disable iff (!rst_n)
    port_pop |-> port_valid && port_pay);

  // A port read that pays and does not leave waits in the held register, paid
  port_paid_kept : assert property (@(posedge clk) disable iff (!rst_n)
    port_pay && !port_pop |=> read_valid && read_paid_q && !read_pay);

  port_only_with_held_empty : assert property (@(posedge clk) disable iff (!rst_n)
    port_valid |-> !read_valid && !read_paid_q && metered);

  // A read piece that starts to wait is paid only if it is the port read paid
  // in the cycle before, so a piece that follows an issued one pays its own way
  new_read_paid_from_port : assert property (@(posedge clk) disable iff (!rst_n)
    $rose(read_valid) |-> read_paid_q == $past(port_pay && !port_pop));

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

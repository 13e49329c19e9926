// QoS regulator of one initiator
//
// AxQOS is compared with the threshold to pick the class of each new burst.
// Critical reads wait in their own queue, and critical write pieces at the
// front of the critical staged queue, until a token bucket in 1/1024 flit
// pays their charge, so bulk packets behind them carry on. One waiting packet
// is paid per cycle, reads and writes taking turns when both wait, and a zero
// rate pays everything at once without metering.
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
  // critical read heads, reserved and granted
  input  logic                       read_push,
  input  gx_head_t                   read_push_head,
  output logic                       read_room,
  output logic                       read_valid,
  output gx_head_t                   read_head,
  input  logic                       read_pop,
  // critical write piece at the front of the staged queue
  input  logic                       write_valid,
  input  logic     [            3:0] write_beats_m1,
  output logic                       write_paid,
  input  logic                       write_pop
);

  localparam int unsigned ReadDepth = 4;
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

  // Critical read queue
  logic read_front_valid;
  logic read_full;
  logic [$clog2(ReadDepth+1)-1:0] read_count;

  gx_fifo #(
    .Depth(ReadDepth),
    .Width(HeadWidth)
  ) u_reads (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (read_push),
    .push_data(read_push_head),
    .pop      (read_pop),
    .valid    (read_front_valid),
    .front    (read_head),
    .full     (read_full),
    .count    (read_count)
  );

  assign read_room = !read_full;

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
  logic    pay;
  logic    take;

  assign read_wait = read_front_valid && !read_paid_q;
  assign write_wait = write_valid && !write_paid_q;
  assign pick_write = write_wait && (!read_wait || write_turn_q);
  assign read_charge = charge_t'(read_head.beats_m1) + charge_t'(3);
  assign write_charge = charge_t'(write_beats_m1) + charge_t'(3);
  assign charge = pick_write ? write_charge : read_charge;

  // Bucket level, whole flits and 1/1024 flit
  level_t                 whole_q;
  logic   [FracWidth-1:0] frac_q;
  logic   [  FracWidth:0] frac_sum;
  logic                   carry;
  level_t                 kept;
  level_t                 spent;
  level_t                 whole_next;
  logic                   cap;

  assign pay = (read_wait || write_wait) && (!metered || whole_q >= level_t'(charge));
  assign take = pay && metered;

  // The kept and spent sums run side by side so that only the final mux waits
  // for the pay decision.
  assign frac_sum = {1'b0, frac_q} + {1'b0, gain[FracWidth-1:0]};
  assign carry = frac_sum[FracWidth] || gain[FracWidth];
  assign kept = whole_q + level_t'(carry);
  assign spent = whole_q - level_t'(charge) + level_t'(carry);
  assign whole_next = take ? spent : kept;
  assign cap = whole_next >= level_t'(size);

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
      else if (pay && !pick_write) read_paid_q <= 1'b1;
      if (write_pop) write_paid_q <= 1'b0;
      else if (pay && pick_write) write_paid_q <= 1'b1;
      if (pay) write_turn_q <= !pick_write;
    end
  end

  assign read_valid = read_front_valid && read_paid_q;
  assign write_paid = write_paid_q;

  logic unused_count;
  assign unused_count = ^read_count;

`ifndef SYNTHESIS
  level_within_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      whole_q < level_t'(size) || (whole_q == level_t'(size) && frac_q == '0) ||
      $changed(
      size
  ));

  level_within_register :
  assert property (@(posedge clk) disable iff (!rst_n) whole_q <= level_t'((1 << DepthWidth) - 1));

  paid_only_with_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> whole_q >= level_t'(charge));

  unmetered_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !metered |-> !take);

  charge_fits_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
      pay |-> charge >= charge_t'(3) && charge <= charge_t'(MaxPacketBeats + 2));

  read_pop_paid :
  assert property (@(posedge clk) disable iff (!rst_n) read_pop |-> read_valid);

  write_pop_paid :
  assert property (@(posedge clk) disable iff (!rst_n) write_pop |-> write_valid && write_paid_q);

  read_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> read_room);

  read_critical :
  assert property (@(posedge clk) disable iff (!rst_n) read_front_valid |-> read_head.crit);

  waiting_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_front_valid && !read_pop |=> read_front_valid && $stable(
      read_head
  ));

  waiting_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_pop |=> write_valid && $stable(
      write_beats_m1
  ));

  paid_read_kept :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_pop |=> read_valid);
`endif

endmodule

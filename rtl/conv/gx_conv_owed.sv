// W beats owed to each write burst, oldest burst first
module gx_conv_owed #(
  parameter int unsigned Depth = 4,
  parameter int unsigned CountWidth = 9,
  localparam int unsigned PtrWidth = $clog2(Depth)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  // a new burst and its AxLEN
  input  logic                  push,
  input  logic [           7:0] push_len,
  // a beat of the oldest burst is taken
  input  logic                  beat,
  output logic                  empty,
  output logic                  full,
  output logic [CountWidth-1:0] head,
  output logic                  head_last
);

  typedef logic [CountWidth-1:0] count_t;

  if (Depth != (1 << PtrWidth) || Depth < 2) begin : g_depth_check
    $error("Depth %0d must be a power of two", Depth);
  end

  // AxLEN is stored as it arrives and the head burst counts its beats, so a
  // push is a plain register write
  logic [   Depth-1:0][7:0] len_q;
  logic [PtrWidth-1:0]      wr_q;
  logic [PtrWidth-1:0]      rd_q;
  logic [  PtrWidth:0]      count_q;
  logic [         7:0]      taken_q;
  logic [         7:0]      head_len;
  logic                     pop;

  assign head_len  = len_q[rd_q];
  assign empty     = count_q == '0;
  assign full      = count_q == (PtrWidth + 1)'(Depth);
  assign head      = count_t'(head_len) + 1'b1 - count_t'(taken_q);
  assign head_last = taken_q == head_len;
  assign pop       = beat && head_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
      taken_q <= '0;
    end else begin
      if (push) wr_q <= wr_q + 1'b1;
      if (pop) rd_q <= rd_q + 1'b1;
      count_q <= count_q + (PtrWidth + 1)'(push) - (PtrWidth + 1)'(pop);
      if (pop) taken_q <= '0;
      else if (beat) taken_q <= taken_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) len_q <= '0;
    else if (push) len_q[wr_q] <= push_len;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  never_pushed_full : assert property (@(posedge clk) disable iff (!rst_n)
      push |-> !full || pop);

  beat_only_when_owed : assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> !empty);

  count_within_depth : assert property (@(posedge clk) disable iff (!rst_n)
      count_q <= (PtrWidth + 1)'(Depth));

  head_within_burst : assert property (@(posedge clk) disable iff (!rst_n)
      !empty |-> taken_q <= head_len);
  // verilog_format: on
`endif

endmodule

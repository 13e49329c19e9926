// Free list of reorder buffer entries, a FIFO that resets full with 0, 1, 2 and so on.
// The entry behind the front is shown too, for a taker that is a cycle late.
module gx_rob_free #(
  parameter int unsigned Entries = 64,
  localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  take,
  output logic [IndexWidth-1:0] front,
  output logic [IndexWidth-1:0] second,
  input  logic                  give,
  input  logic [IndexWidth-1:0] give_index,
  output logic [CountWidth-1:0] count
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  index_t [Entries-1:0] fifo_q;
  index_t               rd_q;
  index_t               wr_q;
  count_t               count_q;

  function automatic index_t wrap_inc(index_t value);
    return (value == index_t'(Entries - 1)) ? '0 : value + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Entries; i++) begin
        fifo_q[i] <= index_t'(i);
      end
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= count_t'(Entries);
    end else begin
      if (give) begin
        fifo_q[wr_q] <= give_index;
        wr_q         <= wrap_inc(wr_q);
      end
      if (take) rd_q <= wrap_inc(rd_q);
      if (take && !give) count_q <= count_q - 1'b1;
      else if (!take && give) count_q <= count_q + 1'b1;
    end
  end

  assign front  = fifo_q[rd_q];
  assign second = fifo_q[wrap_inc(rd_q)];
  assign count  = count_q;

`ifndef SYNTHESIS
  take_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> count_q != '0);

  give_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> take || count_q < count_t'(Entries));

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= count_t'(Entries));
`endif

endmodule

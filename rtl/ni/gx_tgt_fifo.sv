// Flop FIFO of the target interface, front readable in the cycle after a push
module gx_tgt_fifo #(
  parameter int unsigned Depth = 4,
  parameter int unsigned Width = 8,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  push,
  input  logic [     Width-1:0] push_data,
  input  logic                  pop,
  output logic [     Width-1:0] front,
  output logic                  not_empty,
  output logic                  full,
  output logic [CountWidth-1:0] count
);

  localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  logic   [Depth-1:0][Width-1:0] data_q;
  index_t                        rd_q;
  index_t                        wr_q;
  count_t                        count_q;

  function automatic index_t wrap_inc(index_t value);
    return (value == index_t'(Depth - 1)) ? '0 : value + 1'b1;
  endfunction

  // Payload, not reset
  always_ff @(posedge clk) begin
    if (push) data_q[wr_q] <= push_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
    end else begin
      if (push) wr_q <= wrap_inc(wr_q);
      if (pop) rd_q <= wrap_inc(rd_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // Selected by compare so that a depth below a power of two reads no padding
  always_comb begin
    front = '0;
    for (int index = 0; index < Depth; index++) begin
      if (rd_q == index_t'(index)) front = data_q[index];
    end
  end

  assign not_empty = count_q != '0;
  assign full      = count_q == count_t'(Depth);
  assign count     = count_q;

`ifndef SYNTHESIS
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> not_empty);

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth);
`endif

endmodule

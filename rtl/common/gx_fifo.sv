// Small flop FIFO, front entry read straight from its flop
module gx_fifo #(
  parameter int unsigned Depth = 2,
  parameter int unsigned Width = 8,
  // Set, the entry at the write pointer stores push_data in every cycle in
  // which the FIFO is not full, so a late push reaches only the pointers and
  // the count. A push then needs room before this cycle's pop.
  parameter bit StoreWhileRoom = 1'b0,
  localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  push,
  input  logic [     Width-1:0] push_data,
  input  logic                  pop,
  output logic                  valid,
  output logic [     Width-1:0] front,
  output logic                  full,
  output logic [CountWidth-1:0] count
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  logic   [Depth-1:0][Width-1:0] data_q;
  index_t                        rd_q;
  index_t                        wr_q;
  count_t                        count_q;

  function automatic index_t wrap_inc(index_t value);
    return (value == index_t'(Depth - 1)) ? '0 : value + 1'b1;
  endfunction

  logic store;

  assign store = StoreWhileRoom ? !full : push;

  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      if (store && wr_q == index_t'(i)) data_q[i] <= push_data;
    end
  end

  // Read mux over the entries only, since Depth need not be a power of two
  always_comb begin
    front = '0;
    for (int i = 0; i < Depth; i++) begin
      if (rd_q == index_t'(i)) front = data_q[i];
    end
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

  assign valid = count_q != '0;
  assign full  = count_q == count_t'(Depth);
  assign count = count_q;

`ifndef SYNTHESIS
  pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);

  push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || (pop && !StoreWhileRoom));

  if ((1 << CountWidth) - 1 > Depth) begin : g_count_check
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count_q <= count_t'(Depth));
  end
`endif

endmodule

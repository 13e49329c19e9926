// Shift buffer with its head held in a register
//
// Entries shift towards the head, so the head and its valid bit are register
// outputs that a port can show directly. The data of `store` goes into the
// first place left free after this cycle's pop, and only `load` counts it. A
// plain buffer ties the two together, and a user whose decision comes late in
// the cycle stores every cycle and loads late, so the decision reaches only the
// count and the valid bit. A flush empties the buffer and wins over a load.
module gx_head_buf #(
  parameter int unsigned Depth = 2,
  parameter int unsigned Width = 8,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  store,
  input  logic [     Width-1:0] store_data,
  input  logic                  load,
  input  logic                  pop,
  input  logic                  flush = 1'b0,
  output logic                  valid,
  output logic [     Width-1:0] head,
  output logic [CountWidth-1:0] count,
  output logic [CountWidth-1:0] count_next
);

  typedef logic [CountWidth-1:0] count_t;

  logic   [Depth-1:0][Width-1:0] data_q;
  count_t                        count_q;
  logic                          valid_q;
  count_t                        place;

  // Count
  assign place      = count_q - count_t'(pop);
  assign count_next = load ? place + 1'b1 : place;

  // The valid bit takes the load through one gate, because the load can be
  // the latest input of the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else if (flush) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else begin
      count_q <= count_next;
      valid_q <= load || place != '0;
    end
  end

  // Data registers are not reset, the valid bit covers them
  always_ff @(posedge clk) begin
    for (int index = 0; index < Depth; index++) begin
      if (store && place == count_t'(index)) begin
        data_q[index] <= store_data;
      end else if (pop && index < Depth - 1) begin
        data_q[index] <= data_q[index+1];
      end
    end
  end

  assign valid = valid_q;
  assign head  = data_q[0];
  assign count = count_q;

`ifndef SYNTHESIS
  a_load_stored :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> store);
  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load && !flush |-> count_q < count_t'(Depth) || pop);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (count_q != '0));
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !pop && !flush |=> valid && $stable(head));
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !valid && count_q == '0);
`endif

endmodule

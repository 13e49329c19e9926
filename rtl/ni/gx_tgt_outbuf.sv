// Output buffer of an AXI channel of the target, its head held in a register
//
// Entries shift towards the head, so the head and its valid bit are register
// outputs that the port can show directly. A load goes into the first place
// left free after this cycle's pop, and the port's READY only pops.
module gx_tgt_outbuf #(
  parameter int unsigned Depth = 2,
  parameter int unsigned Width = 8,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  load,
  input  logic [     Width-1:0] load_data,
  input  logic                  pop,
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

  assign count_next = count_q + count_t'(load) - count_t'(pop);
  assign place      = count_q - count_t'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else begin
      count_q <= count_next;
      valid_q <= count_next != '0;
    end
  end

  // Data registers are not reset, the valid bit covers them
  always_ff @(posedge clk) begin
    for (int index = 0; index < Depth; index++) begin
      if (load && place == count_t'(index)) begin
        data_q[index] <= load_data;
      end else if (pop && index < Depth - 1) begin
        data_q[index] <= data_q[index+1];
      end
    end
  end

  assign valid = valid_q;
  assign head  = data_q[0];
  assign count = count_q;

`ifndef SYNTHESIS
  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> count_q < count_t'(Depth) || pop);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (count_q != '0));
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !pop |=> valid && $stable(head));
`endif

endmodule

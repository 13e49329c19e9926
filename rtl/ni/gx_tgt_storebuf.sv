// Shift buffer of the target whose data is stored ahead of the decision to keep it
//
// Entries shift towards the head, so the head and its valid bit are register
// outputs. The data of `store` goes into the first place left free after this
// cycle's pop, and only `load` counts it. A decision that comes late in the
// cycle then reaches the count and the valid bit alone, and a stored entry
// that is not counted is overwritten by the next store.
module gx_tgt_storebuf #(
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
  output logic                  valid,
  output logic [     Width-1:0] head,
  output logic [CountWidth-1:0] count
);

  typedef logic [CountWidth-1:0] count_t;

  logic   [Depth-1:0][Width-1:0] data_q;
  count_t                        count_q;
  count_t                        count_next;
  logic                          valid_q;
  count_t                        place;

  // The count with and without the load is ready before the load itself
  count_t                        count_kept;
  count_t                        count_loaded;

  assign place        = count_q - count_t'(pop);
  assign count_kept   = place;
  assign count_loaded = place + 1'b1;
  assign count_next   = load ? count_loaded : count_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else begin
      count_q <= count_next;
      valid_q <= load || count_kept != '0;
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
  assert property (@(posedge clk) disable iff (!rst_n) load |-> count_q < count_t'(Depth) || pop);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (count_q != '0));
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !pop |=> valid && $stable(head));
`endif

endmodule

// Round-robin pick over a request vector, prioritised requests first
module gx_rob_pick #(
  parameter int unsigned Width = 64,
  localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [     Width-1:0] req,
  input  logic [     Width-1:0] prio,
  input  logic                  advance,
  output logic                  grant_valid,
  output logic [IndexWidth-1:0] grant_index,
  output logic [     Width-1:0] grant_onehot
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [Width-1:0] vector_t;

  vector_t eligible;
  vector_t above_last;
  vector_t eligible_above;
  vector_t lowest_any;
  vector_t lowest_above;
  vector_t chosen;
  index_t  last_q;

  // Prioritised requests hide the rest
  assign eligible = ((req & prio) != '0) ? (req & prio) : req;
  assign eligible_above = eligible & above_last;

  // Lowest set bit, through a prefix OR of log2(Width) levels. Written as a
  // search loop or as x & -x, synthesis built a ripple chain.
  function automatic vector_t lowest_set(vector_t value);
    vector_t below;
    below = value << 1;
    for (int step = 1; step < Width; step = step * 2) begin
      below = below | (below << step);
    end
    return value & ~below;
  endfunction

  assign lowest_any = lowest_set(eligible);
  assign lowest_above = lowest_set(eligible_above);
  assign chosen = (eligible_above != '0) ? lowest_above : lowest_any;

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < Width; i++) begin
      if (chosen[i]) grant_index = grant_index | index_t'(i);
    end
  end

  assign grant_valid  = (eligible != '0);
  assign grant_onehot = chosen & {Width{grant_valid}};

  // Positions above the last grant
  always_comb begin
    for (int i = 0; i < Width; i++) begin
      above_last[i] = (index_t'(i) > last_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_q <= index_t'(Width - 1);
    else if (advance && grant_valid) last_q <= grant_index;
  end

`ifndef SYNTHESIS
  grant_is_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> eligible[grant_index]);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> $onehot(chosen));
`endif

endmodule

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

  vector_t       urgent;
  vector_t       above_last;
  vector_t       chosen;
  vector_t [3:0] candidate;
  index_t  [3:0] candidate_index;
  logic    [1:0] which;
  index_t        last_q;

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

  // The prioritised and the plain picks run side by side and the result is
  // chosen at the end, so the request vector reaches the search directly
  assign urgent = req & prio;

  function automatic index_t index_of(vector_t onehot);
    index_t index;
    index = '0;
    for (int i = 0; i < Width; i++) begin
      if (onehot[i]) index = index | index_t'(i);
    end
    return index;
  endfunction

  assign candidate[0] = lowest_set(req);
  assign candidate[1] = lowest_set(req & above_last);
  assign candidate[2] = lowest_set(urgent);
  assign candidate[3] = lowest_set(urgent & above_last);

  for (genvar k = 0; k < 4; k++) begin : g_index
    assign candidate_index[k] = index_of(candidate[k]);
  end

  always_comb begin
    if (urgent != '0) which = ((urgent & above_last) != '0) ? 2'd3 : 2'd2;
    else which = ((req & above_last) != '0) ? 2'd1 : 2'd0;
  end

  assign chosen       = candidate[which];
  assign grant_index  = candidate_index[which];

  assign grant_valid  = (req != '0);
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
  vector_t eligible;

  // Prioritised requests hide the rest
  assign eligible = (urgent != '0) ? urgent : req;

  grant_is_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> eligible[grant_index]);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> $onehot(chosen));
`endif

endmodule

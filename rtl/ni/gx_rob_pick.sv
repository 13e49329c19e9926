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
  typedef logic [4*Width-1:0] ranked_t;

  vector_t urgent;
  vector_t above_last;
  vector_t chosen;
  ranked_t ranked;
  index_t  last_q;

  // Lowest set bit, through a prefix OR of log2 levels. Written as a search
  // loop or as x & -x, synthesis built a ripple chain.
  function automatic ranked_t lowest_set(ranked_t value);
    ranked_t below;
    below = value << 1;
    for (int step = 1; step < 4 * Width; step = step * 2) begin
      below = below | (below << step);
    end
    return value & ~below;
  endfunction

  // The four picks, critical above the last grant, critical, any above the
  // last grant and any, lie side by side in one vector with the first choice
  // lowest, and one search for the lowest set bit picks among them. A select
  // between four separate searches fanned out to every bit of the result and
  // set the R channel's worst path.
  assign urgent = req & prio;
  assign ranked = lowest_set({req, req & above_last, urgent, urgent & above_last});
  assign chosen = ranked[0+:Width] | ranked[Width+:Width] | ranked[2*Width+:Width] |
      ranked[3*Width+:Width];

  function automatic index_t index_of(vector_t onehot);
    index_t index;
    index = '0;
    for (int i = 0; i < Width; i++) begin
      if (onehot[i]) index = index | index_t'(i);
    end
    return index;
  endfunction

  assign grant_index  = index_of(chosen);
  assign grant_valid  = (req != '0);
  assign grant_onehot = chosen;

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

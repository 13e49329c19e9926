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
  output logic [IndexWidth-1:0] grant_index
);

  typedef logic [IndexWidth-1:0] index_t;

  logic   [Width-1:0] eligible;
  logic   [Width-1:0] above_last;
  logic   [Width-1:0] eligible_above;
  index_t             first_any;
  index_t             first_above;
  index_t             last_q;

  // Prioritised requests hide the rest
  assign eligible = ((req & prio) != '0) ? (req & prio) : req;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      above_last[i] = (index_t'(i) > last_q);
    end
  end

  assign eligible_above = eligible & above_last;

  // Lowest set bit, searched from the top so the lowest wins
  always_comb begin
    first_any   = '0;
    first_above = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (eligible[i]) first_any = index_t'(i);
      if (eligible_above[i]) first_above = index_t'(i);
    end
  end

  assign grant_valid = (eligible != '0);
  assign grant_index = (eligible_above != '0) ? first_above : first_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= index_t'(Width - 1);
    end else if (advance && grant_valid) begin
      last_q <= grant_index;
    end
  end

`ifndef SYNTHESIS
  grant_is_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> eligible[grant_index]);
`endif

endmodule

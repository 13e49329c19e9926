// AXI ID to local ID map of one direction
//
// An entry holds an AXI ID, its class and a count of its outstanding bursts. A
// request with a mapped ID takes its entry, provided the class matches, and a
// new ID takes the lowest entry whose count is zero. Responses with the last
// beat of a burst count the entry down.
module gx_init_idmap #(
  parameter int unsigned NumIds = 16,
  parameter int unsigned IdWidth = 8,
  parameter int unsigned CountWidth = 8,
  localparam int unsigned LocalWidth = (NumIds > 1) ? $clog2(NumIds) : 1
) (
  input  logic                               clk,
  input  logic                               rst_n,
  // lookup of the request now presented
  input  logic [   IdWidth-1:0]              lookup_id,
  input  logic                               lookup_crit,
  output logic                               lookup_ok,
  output logic [LocalWidth-1:0]              lookup_local,
  input  logic                               accept,
  // completed bursts
  input  logic                               release_valid,
  input  logic [LocalWidth-1:0]              release_local,
  // AXI ID of every entry
  output logic [    NumIds-1:0][IdWidth-1:0] id_table,
  output logic                               any_busy
);

  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [CountWidth-1:0] count_t;

  count_t [NumIds-1:0]              count_q;
  logic   [NumIds-1:0][IdWidth-1:0] id_q;
  logic   [NumIds-1:0]              crit_q;
  logic   [NumIds-1:0]              busy;
  logic   [NumIds-1:0]              match;
  logic                             hit;
  local_t                           hit_index;
  logic                             free_any;
  local_t                           free_index;

  for (genvar i = 0; i < NumIds; i++) begin : g_entry
    assign busy[i]  = count_q[i] != '0;
    assign match[i] = busy[i] && id_q[i] == lookup_id;
  end

  always_comb begin
    hit_index  = '0;
    free_index = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (match[i]) hit_index = local_t'(i);
      if (!busy[i]) free_index = local_t'(i);
    end
  end

  assign hit = |match;
  assign free_any = !(&busy);
  assign lookup_local = hit ? hit_index : free_index;
  assign lookup_ok = hit ? crit_q[hit_index] == lookup_crit && count_q[hit_index] != '1 : free_any;
  assign id_table = id_q;
  assign any_busy = |busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      id_q    <= '0;
      crit_q  <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        logic up;
        logic down;
        up   = accept && lookup_local == local_t'(i);
        down = release_valid && release_local == local_t'(i);
        if (up && !down) count_q[i] <= count_q[i] + 1'b1;
        else if (down && !up) count_q[i] <= count_q[i] - 1'b1;
      end
      if (accept && !hit) begin
        id_q[free_index]   <= lookup_id;
        crit_q[free_index] <= lookup_crit;
      end
    end
  end

`ifndef SYNTHESIS
  one_entry_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));

  accept_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> lookup_ok);

  release_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> busy[release_local]);

  count_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !(release_valid && release_local == lookup_local) |-> count_q[lookup_local] != '1);

  class_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && hit |-> crit_q[hit_index] == lookup_crit);
`endif

endmodule

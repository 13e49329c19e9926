// AXI ID to local ID map of one direction
//
// An entry holds an AXI ID, its class and a count of its outstanding bursts. A
// request with a mapped ID takes its entry, provided the class matches, and a
// new ID takes the lowest entry whose count is zero. Responses with the last
// beat of a burst count the entry down. Two lookups run side by side, one for
// a request straight from a port and one for a request held in a register, so
// that neither path passes through the other. Accepts and releases are
// registered and enter the table in the next cycle. A lookup also compares
// against the registered accept, whose entry counts as busy meanwhile. The
// side that can be accepted is given ahead of the accept, which comes late.
module gx_init_idmap #(
  parameter int unsigned NumIds = 16,
  parameter int unsigned IdWidth = 8,
  parameter int unsigned CountWidth = 8,
  localparam int unsigned LocalWidth = (NumIds > 1) ? $clog2(NumIds) : 1
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  // lookups of the requests now presented, at most one accepted
  input  logic [           1:0][   IdWidth-1:0] lookup_id,
  input  logic [           1:0]                 lookup_crit,
  output logic [           1:0]                 lookup_ok,
  output logic [           1:0][LocalWidth-1:0] lookup_local,
  input  logic [           1:0]                 accept,
  input  logic                                  accept_side,
  input  logic [     IdWidth-1:0]               held_id_next,
  // completed bursts
  input  logic                                  release_valid,
  input  logic [LocalWidth-1:0]                 release_local,
  // AXI ID of every entry
  output logic [    NumIds-1:0][   IdWidth-1:0] id_table,
  output logic                                  any_busy
);

  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [CountWidth-1:0] count_t;

  // One below the top, so that the registered accept and this one both fit
  localparam count_t CountLimit = count_t'((1 << CountWidth) - 2);

  count_t [ NumIds-1:0]              count_q;
  logic   [ NumIds-1:0][IdWidth-1:0] id_q;
  logic   [ NumIds-1:0]              crit_q;
  logic   [ NumIds-1:0]              busy;
  logic                              free_any;
  local_t                            free_index;

  // Registered accept and release
  logic                              acc_q;
  logic                              acc_new_q;
  local_t                            acc_local_q;
  logic   [IdWidth-1:0]              acc_id_q;
  logic                              acc_crit_q;
  logic                              rel_q;
  local_t                            rel_local_q;

  // Lookups
  logic   [        1:0][ NumIds-1:0] match;
  logic   [        1:0]              table_hit;
  local_t [        1:0]              table_index;
  logic   [        1:0]              acc_match;
  logic   [        1:0]              hit;
  local_t [        1:0]              hit_index;
  logic   [        1:0]              hit_crit;
  logic                              take;
  logic                              take_side;

  // Held side compares, a cycle ahead
  logic   [ NumIds-1:0][IdWidth-1:0] id_next;
  logic   [ NumIds-1:0]              held_same_q;
  logic                              held_acc_same_q;

  for (genvar i = 0; i < NumIds; i++) begin : g_entry
    assign busy[i] = count_q[i] != '0 || (acc_q && acc_local_q == local_t'(i));
  end

  always_comb begin
    free_index = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (!busy[i]) free_index = local_t'(i);
    end
  end

  assign free_any = !(&busy);

  // The held request's want picks the reorder buffer's grant fields, so its ID
  // compares are made from the next table and the next held ID and registered
  for (genvar i = 0; i < NumIds; i++) begin : g_id_next
    assign id_next[i] = (acc_q && acc_new_q && acc_local_q == local_t'(i)) ? acc_id_q : id_q[i];
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumIds; i++) held_same_q[i] <= id_next[i] == held_id_next;
    held_acc_same_q <= lookup_id[take_side] == held_id_next;
  end

  for (genvar side = 0; side < 2; side++) begin : g_lookup
    for (genvar i = 0; i < NumIds; i++) begin : g_match
      if (side == 0) begin : g_port
        assign match[side][i] = count_q[i] != '0 && id_q[i] == lookup_id[side];
      end else begin : g_held
        assign match[side][i] = count_q[i] != '0 && held_same_q[i];
      end
    end

    always_comb begin
      table_index[side] = '0;
      for (int i = NumIds - 1; i >= 0; i--) begin
        if (match[side][i]) table_index[side] = local_t'(i);
      end
    end

    if (side == 0) begin : g_port_acc
      assign acc_match[side] = acc_q && acc_id_q == lookup_id[side];
    end else begin : g_held_acc
      assign acc_match[side] = acc_q && held_acc_same_q;
    end
    assign table_hit[side] = |match[side];
    assign hit[side] = table_hit[side] || acc_match[side];
    assign hit_index[side] = acc_match[side] ? acc_local_q : table_index[side];
    assign hit_crit[side] = acc_match[side] ? acc_crit_q : crit_q[table_index[side]];
    assign lookup_local[side] = hit[side] ? hit_index[side] : free_index;
    assign lookup_ok[side] = hit[side] ?
        hit_crit[side] == lookup_crit[side] && count_q[hit_index[side]] < CountLimit : free_any;
  end

  assign id_table  = id_q;
  assign any_busy  = |busy || rel_q;
  assign take      = |accept;
  assign take_side = accept_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q       <= 1'b0;
      acc_new_q   <= 1'b0;
      acc_local_q <= '0;
      acc_id_q    <= '0;
      acc_crit_q  <= 1'b0;
      rel_q       <= 1'b0;
      rel_local_q <= '0;
    end else begin
      acc_q       <= take;
      acc_new_q   <= !hit[take_side];
      acc_local_q <= lookup_local[take_side];
      acc_id_q    <= lookup_id[take_side];
      acc_crit_q  <= lookup_crit[take_side];
      rel_q       <= release_valid;
      rel_local_q <= release_local;
    end
  end

  // Table, from the registered accept and release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      id_q    <= '0;
      crit_q  <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        logic up;
        logic down;
        up   = acc_q && acc_local_q == local_t'(i);
        down = rel_q && rel_local_q == local_t'(i);
        if (up && !down) count_q[i] <= count_q[i] + 1'b1;
        else if (down && !up) count_q[i] <= count_q[i] - 1'b1;
      end
      if (acc_q && acc_new_q) begin
        id_q[acc_local_q]   <= acc_id_q;
        crit_q[acc_local_q] <= acc_crit_q;
      end
    end
  end

`ifndef SYNTHESIS
  one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept));

  one_entry_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match[0]) && $onehot0(match[1]));

  registered_accept_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(acc_match[0] && table_hit[0]) || table_index[0] == acc_local_q) &&
      (!(acc_match[1] && table_hit[1]) || table_index[1] == acc_local_q));

  accept_on_side :
  assert property (@(posedge clk) disable iff (!rst_n) !accept[!accept_side]);

  accept_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!accept[0] || lookup_ok[0]) && (!accept[1] || lookup_ok[1]));

  release_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rel_q |-> count_q[rel_local_q] != '0);

  count_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_q && !(rel_q && rel_local_q == acc_local_q) |-> count_q[acc_local_q] != '1);

  for (genvar i = 0; i < NumIds; i++) begin : g_held_check
    held_compare_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(lookup_id[1]) |-> held_same_q[i] == (id_q[i] == lookup_id[1]));
  end

  held_accept_compare_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_q && !$isunknown(lookup_id[1]) |-> held_acc_same_q == (acc_id_q == lookup_id[1]));

  new_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) acc_q && acc_new_q |-> count_q[acc_local_q] == '0);
`endif

endmodule

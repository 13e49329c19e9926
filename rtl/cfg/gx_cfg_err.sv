// Error log of the configuration unit
//
// Error events from every tile are registered once, spread on lanes (each
// initiator, then per target its built responses, dropped R and dropped B) and
// counted per cause with an adder tree, so every lane can carry an event in
// every cycle. The first error is the lowest lane with an event while the
// record is empty. A clear from the register block applies to the state before
// the registered events, so an event raised in the cycle of the clearing write
// is kept and one raised before it is cleared with the rest.
module gx_cfg_err
  import gx_pkg::*;
#(
  parameter  int unsigned NumNodes   = 4,
  localparam int unsigned CountWidth = 16,
  localparam int unsigned NumCauses  = 3
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  // events, initiators then targets by node
  input  gx_err_t [2*NumNodes-1:0]                 events,
  // unknown-ID responses per target, bit 1 for B
  input  logic    [  NumNodes-1:0][           1:0] unknown,
  // clears from register writes
  input  logic                                     clear_record,
  input  logic                                     clear_counts,
  input  logic    [ NumCauses-1:0]                 clear_status,
  // first error
  output gx_err_t                                  record,
  // counts per cause: decode, subordinate, protocol
  output logic    [ NumCauses-1:0][CountWidth-1:0] counts,
  output logic    [ NumCauses-1:0]                 status
);

  localparam int unsigned CauseDecode = 0;
  localparam int unsigned CauseSub = 1;
  localparam int unsigned CauseProto = 2;
  localparam int unsigned NumLanes = 4 * NumNodes;
  localparam int unsigned TreeLevels = $clog2(NumLanes);
  localparam int unsigned TreeLeaves = 1 << TreeLevels;
  localparam int unsigned LaneCountWidth = $clog2(NumLanes + 1);
  localparam logic [CountWidth-1:0] CountMax = '1;

  // Cause of each event kind
  function automatic logic [NumCauses-1:0] err_cause(logic valid, gx_err_kind_e kind);
    logic [NumCauses-1:0] cause;
    cause = '0;
    if (valid) begin
      case (kind)
        ErrDecode:               cause[CauseDecode] = 1'b1;
        ErrSlverr, ErrDecerr:    cause[CauseSub] = 1'b1;
        ErrUnknownId, ErrExokay: cause[CauseProto] = 1'b1;
        default:                 cause = '0;
      endcase
    end
    return cause;
  endfunction

  function automatic gx_err_t unknown_event(logic valid, logic [NodeWidth-1:0] node, logic write);
    gx_err_t event_new;
    event_new       = '0;
    event_new.valid = valid;
    event_new.kind  = ErrUnknownId;
    event_new.node  = node;
    event_new.write = write;
    return event_new;
  endfunction

  // Set lanes counted by a pairwise adder tree
  function automatic logic [LaneCountWidth-1:0] tree_count(logic [NumLanes-1:0] lane_bits);
    logic [TreeLeaves-1:0][LaneCountWidth-1:0] partial;
    partial = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      partial[lane] = LaneCountWidth'(lane_bits[lane]);
    end
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int i = 0; i < (TreeLeaves >> level); i++) begin
        partial[i] = partial[2*i] + partial[2*i+1];
      end
    end
    return partial[0];
  endfunction

  // Event intake
  gx_err_t [2*NumNodes-1:0]      events_q;
  logic    [  NumNodes-1:0][1:0] unknown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q  <= '0;
      unknown_q <= '0;
    end else begin
      events_q  <= events;
      unknown_q <= unknown;
    end
  end

  // Lanes in logging order
  gx_err_t [NumLanes-1:0] lanes;

  always_comb begin
    for (int n = 0; n < NumNodes; n++) begin
      lanes[n]              = events_q[n];
      lanes[NumNodes+3*n]   = events_q[NumNodes+n];
      lanes[NumNodes+3*n+1] = unknown_event(unknown_q[n][0], NodeWidth'(n), 1'b0);
      lanes[NumNodes+3*n+2] = unknown_event(unknown_q[n][1], NodeWidth'(n), 1'b1);
    end
  end

  // Per-cause event masks and counts in this cycle
  logic [NumCauses-1:0][      NumLanes-1:0] cause_events;
  logic [NumCauses-1:0][LaneCountWidth-1:0] cause_count;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [NumCauses-1:0] cause;
      cause = err_cause(lanes[lane].valid, lanes[lane].kind);
      for (int c = 0; c < NumCauses; c++) begin
        cause_events[c][lane] = cause[c];
      end
    end
    for (int c = 0; c < NumCauses; c++) begin
      cause_count[c] = tree_count(cause_events[c]);
    end
  end

  // First event of this cycle, lowest lane by a tree of pairs
  gx_err_t first_event;
  logic    any_event;

  always_comb begin
    gx_err_t [TreeLeaves-1:0] pick;
    logic    [TreeLeaves-1:0] pick_valid;
    pick       = '0;
    pick_valid = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      pick[lane]       = lanes[lane];
      pick_valid[lane] = |err_cause(lanes[lane].valid, lanes[lane].kind);
    end
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int i = 0; i < (TreeLeaves >> level); i++) begin
        pick[i]       = pick_valid[2*i] ? pick[2*i] : pick[2*i+1];
        pick_valid[i] = pick_valid[2*i] || pick_valid[2*i+1];
      end
    end
    first_event = pick[0];
    any_event   = pick_valid[0];
  end

  // First error record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record <= '0;
    end else if (clear_record) begin
      record <= '0;
    end else if (any_event && !record.valid) begin
      record <= first_event;
    end
  end

  // Saturating counts
  for (genvar c = 0; c < NumCauses; c++) begin : g_count
    logic [CountWidth:0] count_sum;

    assign count_sum = {1'b0, counts[c]} + (CountWidth + 1)'(cause_count[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counts[c] <= '0;
      end else if (clear_counts) begin
        counts[c] <= '0;
      end else if (count_sum[CountWidth]) begin
        counts[c] <= CountMax;
      end else begin
        counts[c] <= count_sum[CountWidth-1:0];
      end
    end
  end

  // Interrupt causes
  logic [NumCauses-1:0] cause_seen;

  always_comb begin
    for (int c = 0; c < NumCauses; c++) begin
      cause_seen[c] = |cause_events[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status <= (status | cause_seen) & ~clear_status;
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumCauses; c++) begin : g_check
    count_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        counts[c] == CountMax && !clear_counts |=> counts[c] == CountMax);

    // verilog_format: off
    count_never_wraps : assert property (@(posedge clk) disable iff (!rst_n)
      !clear_counts |=> counts[c] >= $past(counts[c]));
    // verilog_format: on

    tree_counts_every_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        cause_count[c] == LaneCountWidth'($countones(
      cause_events[c]
    )));

    status_set_by_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        cause_seen[c] && !clear_status[c] |=> status[c]);
  end

  // verilog_format: off
  record_held_until_clear : assert property (@(posedge clk) disable iff (!rst_n)
    record.valid && !clear_record |=> record == $past(record));
  // verilog_format: on

  record_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      record.valid |-> record.kind inside {ErrDecode, ErrSlverr, ErrDecerr, ErrUnknownId,
                                           ErrExokay});
`endif

endmodule

// Error log of the configuration unit
//
// Error events from every tile are registered once and then counted per cause,
// logged as the first error while the record is empty, and raised as interrupt
// causes. A clear from the register block applies to the state before the
// registered events, so an event raised in the cycle of the clearing write is kept
// and one raised before it is cleared with the rest.
module gx_cfg_err
  import gx_pkg::*;
#(
  parameter  int unsigned NumSources = 8,
  localparam int unsigned CountWidth = 16,
  localparam int unsigned NumCauses  = 3
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  // events, lowest index logged first when several arrive together
  input  gx_err_t [NumSources-1:0]                 events,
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
  localparam int unsigned EventCountWidth = $clog2(NumSources + 1);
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

  // Event intake
  gx_err_t [NumSources-1:0] events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  // Per-cause event masks and counts in this cycle
  logic [NumCauses-1:0][NumSources-1:0] cause_events;
  logic [NumCauses-1:0][EventCountWidth-1:0] cause_count;

  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      logic [NumCauses-1:0] cause;
      cause = err_cause(events_q[source].valid, events_q[source].kind);
      for (int c = 0; c < NumCauses; c++) begin
        cause_events[c][source] = cause[c];
      end
    end
    for (int c = 0; c < NumCauses; c++) begin
      cause_count[c] = '0;
      for (int source = 0; source < NumSources; source++) begin
        cause_count[c] += EventCountWidth'(cause_events[c][source]);
      end
    end
  end

  // First event of this cycle by index
  gx_err_t first_event;
  logic    any_event;

  always_comb begin
    first_event = '0;
    any_event   = 1'b0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (|err_cause(events_q[source].valid, events_q[source].kind)) begin
        first_event = events_q[source];
        any_event   = 1'b1;
      end
    end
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

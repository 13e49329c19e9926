// Gray-coded asynchronous FIFO with a registered read port
//
// Each side counts in binary and publishes its pointer in gray code through a
// synchronizer into the other domain. The entry being presented on the read side
// sits in an output register, so it stays put while the FIFO behind it is
// flushed. A side whose open input is low forces itself full or empty and holds
// its own pointer at zero, which is how both sides are flushed when either one
// is in reset. The pointer synchronizers have no reset, so a side that leaves
// reset sees the other side's true pointer, and it must stay closed until the
// other side has seen it in reset. With DropCut the write side publishes its
// pointer on the falling edge of its clock, and steps back to what it has
// published when wr_live shows that the writer's reset cut the last push.
module gx_async_fifo #(
  parameter int unsigned Width = 8,
  parameter int unsigned Depth = 4,
  parameter int unsigned SyncStages = 3,
  parameter bit DropCut = 1'b0,
  localparam int unsigned AddrWidth = $clog2(Depth),
  localparam int unsigned PtrWidth = AddrWidth + 1
) (
  // write side
  input  logic                 wr_clk,
  input  logic                 wr_rst_n,
  input  logic                 wr_open,
  input  logic                 wr_up,
  input  logic                 wr_live,
  input  logic                 wr_valid,
  output logic                 wr_ready,
  input  logic [    Width-1:0] wr_data,
  // read side
  input  logic                 rd_clk,
  input  logic                 rd_rst_n,
  input  logic                 rd_open,
  output logic                 rd_valid,
  input  logic                 rd_ready,
  output logic [    Width-1:0] rd_data,
  // entries the read side holds, the presented one included
  output logic [AddrWidth+1:0] rd_level
);


  typedef logic [PtrWidth-1:0] ptr_t;

  if (Depth != (1 << AddrWidth) || Depth < 2) begin : g_depth_check
    $error("Depth %0d must be a power of two", Depth);
  end

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrWidth-1] = gray[PtrWidth-1];
    for (int i = PtrWidth - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  // Storage, written on the write clock only
  logic [Depth-1:0][Width-1:0] mem_q;

  // Pointers
  ptr_t wr_bin_q;
  ptr_t wr_gray_q;
  ptr_t rd_bin_q;
  ptr_t rd_gray_q;

  // Write side
  ptr_t wr_bin_next;
  ptr_t rd_gray_sync;
  logic full;
  logic push;

  gx_sync #(
    .Stages(SyncStages),
    .Width (PtrWidth)
  ) u_rd_ptr_sync (
    .clk  (wr_clk),
    .rst_n(1'b1),
    .d    (rd_gray_q),
    .q    (rd_gray_sync)
  );

  assign full        = wr_gray_q == {~rd_gray_sync[PtrWidth-1-:2], rd_gray_sync[PtrWidth-3:0]};
  assign wr_ready    = wr_open && !full;
  assign push        = wr_valid && wr_ready;
  assign wr_bin_next = wr_bin_q + 1'b1;

  // Pointer shown to the read side
  ptr_t wr_shown;
  logic wr_undo;

  if (DropCut) begin : g_drop_cut
    ptr_t wr_shown_q;

    // A push is shown at the falling edge after it only while the writer is
    // up. If its reset fell before that edge, live is low at the next rising
    // edge and the pointer goes back to the shown one, so a push that the
    // reset may have torn is never read. Only the one bit in which the two
    // pointers differ can go metastable here, and it has half a cycle to settle.
    always_ff @(negedge wr_clk or negedge wr_rst_n) begin
      if (!wr_rst_n) wr_shown_q <= '0;
      else if (!wr_open) wr_shown_q <= '0;
      else if (wr_up) wr_shown_q <= wr_gray_q;
    end

    assign wr_shown = wr_shown_q;
    assign wr_undo  = !wr_live;
  end else begin : g_show_at_once
    logic unused_live;

    assign unused_live = ^{wr_up, wr_live};
    assign wr_shown    = wr_gray_q;
    assign wr_undo     = 1'b0;
  end

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (!wr_open) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_undo) begin
      wr_bin_q  <= gray_to_bin(wr_shown);
      wr_gray_q <= wr_shown;
    end else if (push) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (push) mem_q[wr_bin_q[AddrWidth-1:0]] <= wr_data;
  end

  // Read side
  ptr_t             rd_bin_next;
  ptr_t             wr_gray_sync;
  logic             empty;
  logic             pop;
  logic             out_valid_q;
  logic [Width-1:0] out_data_q;

  gx_sync #(
    .Stages(SyncStages),
    .Width (PtrWidth)
  ) u_wr_ptr_sync (
    .clk  (rd_clk),
    .rst_n(1'b1),
    .d    (wr_shown),
    .q    (wr_gray_sync)
  );

  assign empty       = !rd_open || rd_gray_q == wr_gray_sync;
  assign pop         = !empty && (!out_valid_q || rd_ready);
  assign rd_bin_next = rd_bin_q + 1'b1;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q    <= '0;
      rd_gray_q   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (!rd_open) begin
        rd_bin_q  <= '0;
        rd_gray_q <= '0;
      end else if (pop) begin
        rd_bin_q  <= rd_bin_next;
        rd_gray_q <= rd_bin_next ^ (rd_bin_next >> 1);
      end
      if (pop) out_valid_q <= 1'b1;
      else if (rd_ready) out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (pop) out_data_q <= mem_q[rd_bin_q[AddrWidth-1:0]];
  end

  assign rd_valid = out_valid_q;
  assign rd_data = out_data_q;
  assign rd_level = (rd_open ? {1'b0, gray_to_bin(
      wr_gray_sync
  ) - rd_bin_q} : '0) + (AddrWidth + 2)'(out_valid_q);

`ifndef SYNTHESIS
  // Occupancy as each side sees it, which a stale or torn pointer would break
  ptr_t wr_level;
  ptr_t rd_fill;

  assign wr_level = wr_bin_q - gray_to_bin(rd_gray_sync);
  assign rd_fill  = gray_to_bin(wr_gray_sync) - rd_bin_q;

  // verilog_format: off
  wr_gray_one_bit : assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_open && $past(wr_open) |-> $countones(wr_gray_q ^ $past(wr_gray_q)) <= 1);

  rd_gray_one_bit : assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_open && $past(rd_open) |-> $countones(rd_gray_q ^ $past(rd_gray_q)) <= 1);

  wr_shown_one_bit : assert property (@(negedge wr_clk) disable iff (!wr_rst_n)
      wr_open && $past(wr_open) |-> $countones(wr_shown ^ $past(wr_shown)) <= 1);

  // The writer pushes only from a cycle after its reset, when live is back
  no_push_while_down : assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      push |-> !wr_undo);

  never_written_full : assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_open |-> wr_level <= ptr_t'(Depth));

  never_read_empty : assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_open |-> rd_fill <= ptr_t'(Depth));

  rd_valid_held : assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(rd_data));
  // verilog_format: on
`endif

endmodule

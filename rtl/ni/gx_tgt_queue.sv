// Deep request queue of the target, stored behind the RAM wrapper
//
// Entries wait in a 1R1W RAM and the two oldest in a flop stage, whose front is
// what the queue shows. A push into an empty queue goes straight to the stage,
// so an entry is at the front in the cycle after its push, as in a flop FIFO.
// The RAM is read ahead whenever the stage has a place that no read in flight
// will fill, which keeps one pop a cycle going.
module gx_tgt_queue #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 8,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  push,
  input  logic [     Width-1:0] push_data,
  input  logic                  pop,
  output logic                  valid,
  output logic [     Width-1:0] front,
  output logic                  full,
  output logic [CountWidth-1:0] count
);

  localparam int unsigned StageDepth = 2;
  localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic index_t wrap_inc(index_t value);
    return (value == index_t'(Depth - 1)) ? '0 : value + 1'b1;
  endfunction

  // Flop stage at the front
  logic             stage_push;
  logic [Width-1:0] stage_data;
  logic             stage_full;
  logic [      1:0] stage_count;

  gx_fifo #(
    .Depth(StageDepth),
    .Width(Width)
  ) u_stage (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (stage_push),
    .push_data(stage_data),
    .pop      (pop),
    .valid    (valid),
    .front    (front),
    .full     (stage_full),
    .count    (stage_count)
  );

  // RAM behind the stage
  count_t             count_q;
  count_t             ram_count_q;
  index_t             ram_wr_q;
  index_t             ram_rd_q;
  logic               inflight_q;
  logic               direct;
  logic               ram_write;
  logic               ram_read;
  logic               stage_room;
  logic   [Width-1:0] ram_data;

  // A place in the stage after this cycle's pop, not claimed by the read in flight
  assign stage_room = 32'(stage_count) + 32'(inflight_q) < StageDepth + 32'(pop);
  assign ram_read   = ram_count_q != '0 && stage_room;
  assign direct     = push && ram_count_q == '0 && !inflight_q && stage_room;
  assign ram_write  = push && !direct;
  assign stage_push = direct || inflight_q;
  assign stage_data = inflight_q ? ram_data : push_data;

  gx_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (ram_write),
    .wr_addr(ram_wr_q),
    .wr_data(push_data),
    .rd_en  (ram_read),
    .rd_addr(ram_rd_q),
    .rd_data(ram_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      ram_count_q <= '0;
      ram_wr_q    <= '0;
      ram_rd_q    <= '0;
      inflight_q  <= 1'b0;
    end else begin
      count_q     <= count_q + count_t'(push) - count_t'(pop);
      ram_count_q <= ram_count_q + count_t'(ram_write) - count_t'(ram_read);
      inflight_q  <= ram_read;
      if (ram_write) ram_wr_q <= wrap_inc(ram_wr_q);
      if (ram_read) ram_rd_q <= wrap_inc(ram_rd_q);
    end
  end

  assign full  = count_q == count_t'(Depth);
  assign count = count_q;

  logic unused_stage_full;
  assign unused_stage_full = stage_full;

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= count_t'(Depth));
  a_parts_add_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_q) == 32'(ram_count_q) + 32'(inflight_q) + 32'(stage_count));
  a_front_when_any :
  assert property (@(posedge clk) disable iff (!rst_n) count_q != '0 && !inflight_q |-> valid);
`endif

endmodule

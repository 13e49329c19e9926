// Two-entry buffer whose head is read straight from a register
module gx_conv_buf #(
  parameter int unsigned Width = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [Width-1:0] push_data,
  input  logic             pop,
  output logic             valid,
  output logic [Width-1:0] head,
  output logic             full,
  output logic [      1:0] count
);

  logic             head_valid_q;
  logic             tail_valid_q;
  logic [Width-1:0] head_q;
  logic [Width-1:0] tail_q;

  // A push goes to the head when it is free or leaving and nothing waits
  // behind it, and to the tail otherwise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else if (pop) begin
      head_valid_q <= tail_valid_q || push;
      tail_valid_q <= tail_valid_q && push;
    end else if (push) begin
      head_valid_q <= 1'b1;
      tail_valid_q <= head_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      head_q <= tail_valid_q ? tail_q : push_data;
      if (tail_valid_q && push) tail_q <= push_data;
    end else if (push) begin
      if (head_valid_q) tail_q <= push_data;
      else head_q <= push_data;
    end
  end

  assign valid = head_valid_q;
  assign head  = head_q;
  assign full  = tail_valid_q;
  assign count = {tail_valid_q, head_valid_q && !tail_valid_q};

`ifndef SYNTHESIS
  // verilog_format: off
  pop_only_valid : assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> head_valid_q);

  push_only_with_room : assert property (@(posedge clk) disable iff (!rst_n)
      push |-> !tail_valid_q || pop);

  tail_behind_head : assert property (@(posedge clk) disable iff (!rst_n)
      tail_valid_q |-> head_valid_q);

  head_held : assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q && !pop |=> head_valid_q && $stable(head_q));
  // verilog_format: on
`endif

endmodule

// Raw reset of a mesh-clock port, its up and live flops and the mesh side's view of it
module gx_cut_port (
  input  logic clk,
  // the raw reset falls in this cycle
  input  logic fall,
  // it falls after the falling edge, up to the setup window of the next rising edge
  input  logic late,
  // what live takes when the reset falls before the falling edge, close to it
  input  logic sample,
  // the raw reset rises in this cycle
  input  logic rise,
  // the mesh side sees the reset at the third edge after it falls, not the second
  input  logic sync_late,
  // port_up rises at the next edge
  input  logic reopen,
  output logic up,
  output logic live,
  output logic up_at_edge,
  output logic tear,
  output logic port_up
);

  logic       low = 1'b0;
  logic [1:0] low_edges = 2'd2;
  logic [1:0] high_edges = 2'd2;
  logic [1:0] down_edges = 2'd0;
  logic       up_q = 1'b1;
  logic       port_up_q = 1'b1;
  logic       early;

  // Reset pulses of two cycles or more
  always_comb begin
    assume (!fall || !low);
    assume (!rise || low && low_edges == 2'd2);
    assume (!reopen || !port_up_q && down_edges == 2'd0 && up_q && high_edges == 2'd2 && !fall);
  end

  // up is cleared at once, live samples it at the falling edge
  assign early = fall && !late;
  assign up = up_q;
  assign live = up_q && !(early && !sample);
  assign up_at_edge = up_q && !early;
  assign tear = fall && late;
  assign port_up = port_up_q;

  always_ff @(posedge clk) begin
    low <= low && !rise || fall;

    if (fall) begin
      low_edges <= 2'd1;
    end else if (low && low_edges != 2'd2) begin
      low_edges <= low_edges + 2'd1;
    end

    if (fall || low && !rise) begin
      high_edges <= 2'd0;
    end else if (rise) begin
      high_edges <= 2'd1;
    end else if (high_edges != 2'd2) begin
      high_edges <= high_edges + 2'd1;
    end

    // up rises at the second rising edge after the rise
    up_q <= !fall && (rise ? 1'b0 : !low && (high_edges != 2'd0));

    // Mesh side's view through the reset handshake
    if (fall) begin
      down_edges <= 2'd1;
    end else if (down_edges == 2'd1 && !sync_late || down_edges == 2'd2) begin
      down_edges <= 2'd0;
      port_up_q  <= 1'b0;
    end else if (down_edges == 2'd1) begin
      down_edges <= 2'd2;
    end else if (reopen) begin
      port_up_q <= 1'b1;
    end
  end

endmodule

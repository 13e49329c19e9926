// Reset handshake between the two sides of an asynchronous converter
//
// Each side raises its up flag only once its echo shows that the other side
// has seen it down, so even a short reset is always noticed across the
// crossing. A side opens its FIFO ends when it is up, sees the other side up,
// and sees that the other side has seen it up. While closed, a side holds its
// FIFO pointers at zero. The views and echoes have no reset, so each side keeps
// tracking the other through its own reset.
module gx_conv_gate (
  input  logic ep_clk,
  input  logic ep_rst_n,
  input  logic clk,
  input  logic rst_n,
  output logic ep_live,
  output logic ep_open,
  output logic ep_mesh_up,
  output logic mesh_up,
  output logic mesh_open
);

  logic ep_up_q;
  logic ep_view;
  logic ep_echo;
  logic mesh_up_q;
  logic mesh_view;
  logic mesh_echo;

  gx_rst_sync #(
    .Stages(2)
  ) u_ep_rst (
    .clk       (ep_clk),
    .rst_n     (ep_rst_n),
    .sync_rst_n(ep_live)
  );

  // Up flags
  always_ff @(posedge ep_clk or negedge ep_live) begin
    if (!ep_live) ep_up_q <= 1'b0;
    else if (!ep_echo) ep_up_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mesh_up_q <= 1'b0;
    else if (!mesh_echo) mesh_up_q <= 1'b1;
  end

  // Views of the other side and echoes of those views
  gx_sync #(
    .Stages(2),
    .Width (1)
  ) u_mesh_view (
    .clk  (clk),
    .rst_n(1'b1),
    .d    (ep_up_q),
    .q    (mesh_view)
  );

  gx_sync #(
    .Stages(2),
    .Width (1)
  ) u_ep_view (
    .clk  (ep_clk),
    .rst_n(1'b1),
    .d    (mesh_up_q),
    .q    (ep_view)
  );

  gx_sync #(
    .Stages(2),
    .Width (1)
  ) u_mesh_echo (
    .clk  (clk),
    .rst_n(1'b1),
    .d    (ep_view),
    .q    (mesh_echo)
  );

  gx_sync #(
    .Stages(2),
    .Width (1)
  ) u_ep_echo (
    .clk  (ep_clk),
    .rst_n(1'b1),
    .d    (mesh_view),
    .q    (ep_echo)
  );

  assign ep_open   = ep_up_q && ep_view && ep_echo;
  assign mesh_open = mesh_up_q && mesh_view && mesh_echo;
  assign ep_mesh_up = ep_view;
  assign mesh_up    = mesh_up_q && mesh_echo;

`ifndef SYNTHESIS
  // verilog_format: off
  // From the second edge of a reset, so that a start with the reset already
  // low (no falling edge) is not flagged
  ep_closed_in_reset : assert property (@(posedge ep_clk) !ep_live ##1 !ep_live |-> !ep_open);

  mesh_closed_in_reset : assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !mesh_open);

  // verilog_format: on
`endif

endmodule

// Input buffer of a mesh-clock initiator port, with handshakes cut by the port reset
module gx_cut_load_buf_top
  import gx_load_buf_torn_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  // port reset
  input logic                fall,
  input logic                late,
  input logic                sample,
  input logic                rise,
  // manager, and what it drives once its reset has cut the handshake
  input logic                request,
  input logic [   Width-1:0] payload,
  input logic [   Width-1:0] payload_after,
  // initiator
  input logic                take,
  input logic [PickBits-1:0] pick
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  up;
  logic                  live;
  logic                  up_at_edge;
  logic                  tear;
  logic                  ready;
  logic                  load;
  logic                  pop;
  logic                  valid;
  logic [     Width-1:0] head;
  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] held_count;

  gx_cut_port port (
    .clk,
    .fall,
    .late,
    .sample,
    .rise,
    .sync_late (1'b0),
    .reopen    (1'b0),
    .up,
    .live,
    .up_at_edge,
    .tear,
    .port_up   ()
  );

  // Handshake
  assign ready = up_at_edge && count != Depth;
  assign load = request && ready;
  assign pop = take && valid;

  gx_load_buf_torn buffer (
    .clk,
    .rst_n,
    .live,
    .store_data      (payload),
    .load,
    .pop,
    .valid,
    .head,
    .count,
    .held_count,
    .store_data_after(payload_after),
    .load_after      (1'b0),
    .tear,
    .pick
  );

  gx_cut_ref #(
    .Width(Width),
    .Depth(Depth)
  ) reference (
    .clk,
    .rst_n,
    .live,
    .push     (load && !tear),
    .push_data(payload),
    .shown    (valid),
    .head,
    .pop
  );

endmodule

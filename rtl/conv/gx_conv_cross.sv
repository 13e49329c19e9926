// Clock crossing of the five AXI channels of one port
//
// Requests cross one way and responses the other, each channel through its own
// asynchronous FIFO. ReqToMesh is set at an initiator port, where requests come
// from the port clock, and clear at a target port. The reset handshake opens
// the FIFO ends. At a target port a port reset leaves the response FIFOs
// alone, so the mesh side still takes the responses received before it, and
// the mesh side stays closed until they are all out.
module gx_conv_cross #(
  parameter bit ReqToMesh = 1'b1,
  parameter int unsigned AxWidth = 73,
  parameter int unsigned WWidth = 73,
  parameter int unsigned RWidth = 75,
  parameter int unsigned BWidth = 10,
  parameter int unsigned RspDepth = 8,
  parameter int unsigned WDepth = 8,
  parameter int unsigned BDepth = RspDepth,
  localparam int unsigned WLevelWidth = $clog2(WDepth) + 2
) (
  input  logic                   ep_clk,
  input  logic                   ep_rst_n,
  input  logic                   clk,
  input  logic                   rst_n,
  output logic                   ep_live,
  output logic                   ep_open,
  output logic                   mesh_open,
  output logic                   port_up,
  output logic                   rsp_clear,
  // requests into the crossing
  input  logic                   in_aw_valid,
  output logic                   in_aw_ready,
  input  logic [    AxWidth-1:0] in_aw,
  input  logic                   in_w_valid,
  output logic                   in_w_ready,
  input  logic [     WWidth-1:0] in_w,
  input  logic                   in_ar_valid,
  output logic                   in_ar_ready,
  input  logic [    AxWidth-1:0] in_ar,
  // requests out of the crossing
  output logic                   out_aw_valid,
  input  logic                   out_aw_ready,
  output logic [    AxWidth-1:0] out_aw,
  output logic                   out_w_valid,
  input  logic                   out_w_ready,
  output logic [     WWidth-1:0] out_w,
  output logic [WLevelWidth-1:0] out_w_level,
  output logic                   out_ar_valid,
  input  logic                   out_ar_ready,
  output logic [    AxWidth-1:0] out_ar,
  // responses into the crossing
  input  logic                   in_r_valid,
  output logic                   in_r_ready,
  input  logic [     RWidth-1:0] in_r,
  input  logic                   in_b_valid,
  output logic                   in_b_ready,
  input  logic [     BWidth-1:0] in_b,
  // responses out of the crossing
  output logic                   out_r_valid,
  input  logic                   out_r_ready,
  output logic [     RWidth-1:0] out_r,
  output logic                   out_b_valid,
  input  logic                   out_b_ready,
  output logic [     BWidth-1:0] out_b
);

  logic       gate_open;
  logic       ep_mesh_up;
  logic       mesh_up;
  logic       hold_q;
  logic       mesh_held;
  logic [1:0] settle_q;
  logic       settled;

  gx_conv_gate u_gate (
    .ep_clk    (ep_clk),
    .ep_rst_n  (ep_rst_n),
    .clk       (clk),
    .rst_n     (rst_n),
    .ep_live   (ep_live),
    .ep_open   (ep_open),
    .ep_mesh_up(ep_mesh_up),
    .mesh_up   (mesh_up),
    .mesh_open (gate_open)
  );

  // The port counts as in reset until the responses it received before the
  // reset are out. The gate falls two cycles after the port reset, the last
  // pointer that the port side publishes goes out before the reset falls, and
  // it takes up to four cycles to cross, so the FIFOs are read as empty only
  // from the third cycle after the gate fell.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_q <= 1'b1;
    else if (!gate_open) hold_q <= 1'b1;
    else if (!mesh_held) hold_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= '0;
    else if (!hold_q) settle_q <= '0;
    else if (!settled) settle_q <= settle_q + 1'b1;
  end

  assign settled   = settle_q == 2'd3;
  assign mesh_open = gate_open && !hold_q;
  assign port_up   = gate_open;

  // Ends of the request and response FIFOs
  logic req_wr_clk;
  logic req_wr_rst_n;
  logic req_wr_open;
  logic req_rd_clk;
  logic req_rd_rst_n;
  logic req_rd_open;
  logic rsp_wr_rst_n;
  logic rsp_wr_open;
  logic rsp_push_open;
  logic rsp_up;
  logic rsp_live;
  logic rsp_rd_rst_n;
  logic rsp_rd_open;
  logic rsp_empty;
  logic r_push_ready;
  logic b_push_ready;

  if (ReqToMesh) begin : g_req_to_mesh
    assign req_wr_clk    = ep_clk;
    assign req_wr_rst_n  = ep_live;
    assign req_wr_open   = ep_open;
    assign req_rd_clk    = clk;
    assign req_rd_rst_n  = rst_n;
    assign req_rd_open   = mesh_open;
    assign rsp_wr_rst_n  = rst_n;
    assign rsp_wr_open   = mesh_open;
    assign rsp_push_open = 1'b1;
    assign rsp_up        = 1'b1;
    assign rsp_live      = 1'b1;
    assign rsp_rd_rst_n  = ep_live;
    assign rsp_rd_open   = ep_open;
    assign mesh_held     = 1'b0;
    assign rsp_clear     = 1'b1;

    logic unused_rsp_state;
    assign unused_rsp_state = ^{mesh_up, ep_mesh_up, rsp_empty, settled};
  end else begin : g_req_to_port
    assign req_wr_clk    = clk;
    assign req_wr_rst_n  = rst_n;
    assign req_wr_open   = mesh_open;
    assign req_rd_clk    = ep_clk;
    assign req_rd_rst_n  = ep_live;
    assign req_rd_open   = ep_open;

    // A port reset alone keeps the response FIFOs, so the mesh side still reads
    // what was pushed before it, and pushes wait for the port side to be open.
    // The write pointers are cleared when the port side sees the mesh down,
    // together with its own dropping of responses, and reset only when both
    // resets are asserted, as at power-on. Clearing them at once on the mesh
    // reset would compare them with a stale read pointer and drop RREADY.
    assign rsp_wr_rst_n  = ep_live || rst_n;
    assign rsp_wr_open   = ep_mesh_up;
    assign rsp_push_open = ep_open;
    assign rsp_rd_rst_n  = rst_n;
    assign rsp_rd_open   = mesh_up;
    assign mesh_held     = !(settled && rsp_empty);
    assign rsp_clear     = (gate_open && !hold_q) || (settled && rsp_empty);

    // A port reset can tear an R or B push at the edge it falls on. The push
    // waits on up, which the raw reset clears, and it is taken back unless the
    // port was still up at the falling edge after it.
    gx_live_sample u_rsp_live (
      .clk       (ep_clk),
      .rst_n     (rsp_wr_rst_n),
      .port_rst_n(ep_rst_n),
      .up        (rsp_up),
      .live      (rsp_live)
    );
  end

  // Only the W level is used, to start a W burst at a target port
  logic [3:0] aw_level;
  logic [3:0] ar_level;
  logic [$clog2(RspDepth)+1:0] r_level;
  logic [$clog2(BDepth)+1:0] b_level;
  logic unused_levels;

  assign unused_levels = ^{aw_level, ar_level};
  assign rsp_empty     = r_level == '0 && b_level == '0;

  // Requests
  gx_async_fifo #(
    .Width(AxWidth),
    .Depth(4)
  ) u_aw_fifo (
    .wr_clk  (req_wr_clk),
    .wr_rst_n(req_wr_rst_n),
    .wr_open (req_wr_open),
    .wr_up   (1'b1),
    .wr_live (1'b1),
    .wr_valid(in_aw_valid),
    .wr_ready(in_aw_ready),
    .wr_data (in_aw),
    .rd_clk  (req_rd_clk),
    .rd_rst_n(req_rd_rst_n),
    .rd_open (req_rd_open),
    .rd_valid(out_aw_valid),
    .rd_ready(out_aw_ready),
    .rd_data (out_aw),
    .rd_level(aw_level)
  );

  gx_async_fifo #(
    .Width(WWidth),
    .Depth(WDepth)
  ) u_w_fifo (
    .wr_clk  (req_wr_clk),
    .wr_rst_n(req_wr_rst_n),
    .wr_open (req_wr_open),
    .wr_up   (1'b1),
    .wr_live (1'b1),
    .wr_valid(in_w_valid),
    .wr_ready(in_w_ready),
    .wr_data (in_w),
    .rd_clk  (req_rd_clk),
    .rd_rst_n(req_rd_rst_n),
    .rd_open (req_rd_open),
    .rd_valid(out_w_valid),
    .rd_ready(out_w_ready),
    .rd_data (out_w),
    .rd_level(out_w_level)
  );

  gx_async_fifo #(
    .Width(AxWidth),
    .Depth(4)
  ) u_ar_fifo (
    .wr_clk  (req_wr_clk),
    .wr_rst_n(req_wr_rst_n),
    .wr_open (req_wr_open),
    .wr_up   (1'b1),
    .wr_live (1'b1),
    .wr_valid(in_ar_valid),
    .wr_ready(in_ar_ready),
    .wr_data (in_ar),
    .rd_clk  (req_rd_clk),
    .rd_rst_n(req_rd_rst_n),
    .rd_open (req_rd_open),
    .rd_valid(out_ar_valid),
    .rd_ready(out_ar_ready),
    .rd_data (out_ar),
    .rd_level(ar_level)
  );

  // Responses, the other way
  assign in_r_ready = r_push_ready && rsp_push_open && rsp_up;
  assign in_b_ready = b_push_ready && rsp_push_open && rsp_up;

  gx_async_fifo #(
    .Width  (RWidth),
    .Depth  (RspDepth),
    .DropCut(!ReqToMesh)
  ) u_r_fifo (
    .wr_clk  (req_rd_clk),
    .wr_rst_n(rsp_wr_rst_n),
    .wr_open (rsp_wr_open),
    .wr_up   (rsp_up),
    .wr_live (rsp_live),
    .wr_valid(in_r_valid && rsp_push_open && rsp_up),
    .wr_ready(r_push_ready),
    .wr_data (in_r),
    .rd_clk  (req_wr_clk),
    .rd_rst_n(rsp_rd_rst_n),
    .rd_open (rsp_rd_open),
    .rd_valid(out_r_valid),
    .rd_ready(out_r_ready),
    .rd_data (out_r),
    .rd_level(r_level)
  );

  gx_async_fifo #(
    .Width  (BWidth),
    .Depth  (BDepth),
    .DropCut(!ReqToMesh)
  ) u_b_fifo (
    .wr_clk  (req_rd_clk),
    .wr_rst_n(rsp_wr_rst_n),
    .wr_open (rsp_wr_open),
    .wr_up   (rsp_up),
    .wr_live (rsp_live),
    .wr_valid(in_b_valid && rsp_push_open && rsp_up),
    .wr_ready(b_push_ready),
    .wr_data (in_b),
    .rd_clk  (req_wr_clk),
    .rd_rst_n(rsp_rd_rst_n),
    .rd_open (rsp_rd_open),
    .rd_valid(out_b_valid),
    .rd_ready(out_b_ready),
    .rd_data (out_b),
    .rd_level(b_level)
  );

endmodule

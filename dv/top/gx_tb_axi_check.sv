// AXI handshake rules at one port: a raised VALID holds with a stable payload until READY
module gx_tb_axi_check
  import gx_axi_pkg::*;
#(
  parameter string Port = "initiator",
  parameter int Node = 0
) (
  input logic           clk,
  input logic           rst_n,
  input gx_axi_req512_t req,
  input gx_axi_rsp512_t rsp
);

  // Request channels
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req.ar_valid && !rsp.ar_ready |=> req.ar_valid && $stable(req.ar))
  else $fatal(1, "%s %0d: ARVALID dropped or AR changed before ARREADY", Port, Node);

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req.aw_valid && !rsp.aw_ready |=> req.aw_valid && $stable(req.aw))
  else $fatal(1, "%s %0d: AWVALID dropped or AW changed before AWREADY", Port, Node);

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req.w_valid && !rsp.w_ready |=> req.w_valid && $stable(req.w))
  else $fatal(1, "%s %0d: WVALID dropped or W changed before WREADY", Port, Node);

  // Response channels
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp.r_valid && !req.r_ready |=> rsp.r_valid && $stable(rsp.r))
  else $fatal(1, "%s %0d: RVALID dropped or R changed before RREADY", Port, Node);

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp.b_valid && !req.b_ready |=> rsp.b_valid && $stable(rsp.b))
  else $fatal(1, "%s %0d: BVALID dropped or B changed before BREADY", Port, Node);

endmodule

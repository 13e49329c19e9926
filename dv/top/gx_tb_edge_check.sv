// AXI timing at one port: every signal changes only in the time step of a rising edge of the port
// clock
module gx_tb_edge_check
  import gx_axi_pkg::*;
  import gx_tb_pkg::*;
#(
  parameter string Port = "initiator",
  parameter int Node = 0
) (
  input logic           clk,
  input logic           rst_n,
  input gx_axi_req512_t req,
  input gx_axi_rsp512_t rsp
);

  logic           armed;
  int unsigned    changes;
  realtime        edge_time;
  gx_axi_req512_t req_seen;
  gx_axi_rsp512_t rsp_seen;

  // Reset is asynchronous, so the check starts at the first rising edge out of
  // reset and pauses while reset is asserted
  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    armed <= rst_n;
  end

  always @(posedge clk) edge_time = $realtime;

  function automatic string moved(logic [1023:0] now, logic [1023:0] seen, string name);
    return now !== seen ? {" ", name} : "";
  endfunction

  function automatic string changed_signals();
    string names;
    names = {moved(req.ar_valid, req_seen.ar_valid, "ARVALID"), moved(req.ar, req_seen.ar, "AR"),
            moved(req.aw_valid, req_seen.aw_valid, "AWVALID"), moved(req.aw, req_seen.aw, "AW"),
            moved(req.w_valid, req_seen.w_valid, "WVALID"), moved(req.w.data, req_seen.w.data, "WDATA"),
            moved(req.w.strb, req_seen.w.strb, "WSTRB"), moved(req.w.last, req_seen.w.last, "WLAST"),
            moved(req.r_ready, req_seen.r_ready, "RREADY"), moved(req.b_ready, req_seen.b_ready, "BREADY"),
            moved(rsp.ar_ready, rsp_seen.ar_ready, "ARREADY"),
            moved(rsp.aw_ready, rsp_seen.aw_ready, "AWREADY"),
            moved(rsp.w_ready, rsp_seen.w_ready, "WREADY"), moved(rsp.r_valid, rsp_seen.r_valid, "RVALID"),
            moved(rsp.r, rsp_seen.r, "R"), moved(rsp.b_valid, rsp_seen.b_valid, "BVALID"),
            moved(rsp.b, rsp_seen.b, "B")};
    return names == "" ? " a signal that is back at its old value in the same time step" : names;
  endfunction

  // A change outside the time step of a rising edge came from some other clock or reset. Every
  // one is reported, and the test fails at its end.
  always @(req or rsp) begin
    if (armed && rst_n) begin
      changes++;
      if ($realtime != edge_time) begin
        late_fail("port edge", $sformatf("%s %0d:%s changed %0.3f ns after a rising edge of the port clock, with the clock %s",
                                         Port, Node, changed_signals(), $realtime - edge_time,
                                         clk ? "high" : "low"));
      end
    end
    req_seen = req;
    rsp_seen = rsp;
  end

  final begin
    if (changes == 0) $fatal(1, "%s %0d: no port signal changed out of reset", Port, Node);
  end

endmodule

bind gx_tb_axi_check gx_tb_edge_check #(
  .Port(Port),
  .Node(Node)
) u_edge (
  .clk  (clk),
  .rst_n(rst_n),
  .req  (req),
  .rsp  (rsp)
);

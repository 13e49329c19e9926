// AXI manager at one initiator port with response backpressure under test control
module gx_reset_manager
  import gx_axi_pkg::*;
  import gx_reset_pkg::*;
#(
  parameter int Node = 0,
  parameter int PortBytes = 8
) (
  input  logic           clk,
  input  logic           rst_n,
  output gx_axi_req512_t req,
  input  gx_axi_rsp512_t rsp
);

  localparam int Size = $clog2(PortBytes);

  bit           hold_resp;
  gx_axi_ax_t   aw_queue[$];
  gx_axi_ax_t   ar_queue[$];
  gx_axi_w512_t w_queue[$];
  ax_rec_t      aw_log[$];
  ax_rec_t      ar_log[$];
  rsp_rec_t     r_log[$];
  rsp_rec_t     b_log[$];
  int           edges_since_reset;

  initial begin
    req = '0;
    hold_resp = 0;
    edges_since_reset = 0;
  end

  function automatic gx_axi_ax_t make_ax(int id, longint addr, int len);
    gx_axi_ax_t ax;
    ax = '0;
    ax.id = 8'(id);
    ax.addr = 40'(addr);
    ax.len = 8'(len);
    ax.size = 3'(Size);
    ax.burst = 2'b01;
    // Not modifiable, so that a narrow port's bursts are not packed and the target port shows
    // one beat per manager beat, which the held W beats of the test rely on
    ax.cache = 4'h1;
    return ax;
  endfunction

  function automatic ax_rec_t record(gx_axi_ax_t ax);
    return '{id: int'(ax.id), addr: longint'(ax.addr), len: int'(ax.len), size: int'(ax.size),
             burst: int'(ax.burst), shown: 0, taken: $realtime};
  endfunction

  // Requests, called away from the rising edge of clk
  task automatic load();
    if (!req.aw_valid && aw_queue.size() != 0) begin
      req.aw = aw_queue.pop_front();
      req.aw_valid = 1'b1;
    end
    if (!req.w_valid && w_queue.size() != 0) begin
      req.w = w_queue.pop_front();
      req.w_valid = 1'b1;
    end
    if (!req.ar_valid && ar_queue.size() != 0) begin
      req.ar = ar_queue.pop_front();
      req.ar_valid = 1'b1;
    end
  endtask

  task automatic write(int id, longint addr, int len);
    aw_queue.push_back(make_ax(id, addr, len));
    for (int beat = 0; beat <= len; beat++) begin
      gx_axi_w512_t w;
      w = '0;
      for (int lane = 0; lane < PortBytes; lane++) begin
        w.data[lane*8+:8] = write_byte(addr + beat * PortBytes + lane);
        w.strb[lane] = 1'b1;
      end
      w.last = beat == len;
      w_queue.push_back(w);
    end
    load();
  endtask

  task automatic read(int id, longint addr, int len);
    ar_queue.push_back(make_ax(id, addr, len));
    load();
  endtask

  function automatic int beats_of(int id, bit write);
    int count;
    count = 0;
    if (write) begin
      foreach (b_log[i]) if (b_log[i].id == id) count++;
    end else begin
      foreach (r_log[i]) if (r_log[i].id == id) count++;
    end
    return count;
  endfunction

  // Channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req <= '0;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      edges_since_reset <= 0;
    end else begin
      edges_since_reset <= edges_since_reset + 1;
      if (edges_since_reset < 2 && (req.aw_valid && rsp.aw_ready || req.w_valid && rsp.w_ready
                                    || req.ar_valid && rsp.ar_ready)) begin
        $fatal(1, "initiator %0d: transfer accepted in the first two cycles after reset", Node);
      end

      if (req.aw_valid && rsp.aw_ready) begin
        aw_log.push_back(record(req.aw));
        if (aw_queue.size() != 0) req.aw <= aw_queue.pop_front();
        else req.aw_valid <= 1'b0;
      end
      if (req.w_valid && rsp.w_ready) begin
        if (w_queue.size() != 0) req.w <= w_queue.pop_front();
        else req.w_valid <= 1'b0;
      end
      if (req.ar_valid && rsp.ar_ready) begin
        ar_log.push_back(record(req.ar));
        if (ar_queue.size() != 0) req.ar <= ar_queue.pop_front();
        else req.ar_valid <= 1'b0;
      end

      if (rsp.r_valid && req.r_ready) begin
        r_log.push_back('{id: int'(rsp.r.id), resp: rsp.r.resp, data: rsp.r.data, last: rsp.r.last,
                          taken: $realtime});
      end
      if (rsp.b_valid && req.b_ready) begin
        b_log.push_back('{id: int'(rsp.b.id), resp: rsp.b.resp, data: '0, last: 1'b1,
                          taken: $realtime});
      end
      req.r_ready <= !hold_resp;
      req.b_ready <= !hold_resp;
    end
  end

endmodule

// Router input port: VC buffers, VC state, lookahead route and credit return
//
// Each VC has a flop FIFO of VcDepth flits, written from the link and popped by
// a switch grant into the switch traversal register. The allocator sees only
// registered state: the front flit, the route (the head's port field, latched
// when the head leaves), the active bit and whether a tail is held. We compute
// the next hop's route for every front head in parallel with allocation, so the
// grant only selects among ready-made words on its way into the register.
module gx_input_unit
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                            clk,
  input  logic                            rst_n,
  // link in
  input  gx_flit_ctl_t                    in_ctl,
  input  logic         [PayloadWidth-1:0] in_payload,
  output logic         [      NumVcs-1:0] credit_out,
  // front of each VC, to the allocator
  output logic         [      NumVcs-1:0] vc_valid,
  output logic         [      NumVcs-1:0] vc_head,
  output logic         [      NumVcs-1:0] vc_tail,
  output gx_port_e     [      NumVcs-1:0] vc_route,
  output logic         [      NumVcs-1:0] vc_active,
  output logic         [      NumVcs-1:0] vc_tail_held,
  // grants from the allocator
  input  logic         [      NumVcs-1:0] vc_alloc_grant,
  input  logic                            sw_grant_valid,
  input  gx_vc_t                          sw_grant_vc,
  input  logic         [      NumVcs-1:0] sw_grant_hot,
  // switch traversal register, to the crossbar
  output gx_flit_ctl_t                    sw_ctl,
  output logic         [PayloadWidth-1:0] sw_payload,
  output gx_port_e                        sw_port
);

  localparam int unsigned Depth = Cfg.VcDepth;
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam gx_coord_t MyCoordX = gx_coord_t'(MyX);
  localparam gx_coord_t MyCoordY = gx_coord_t'(MyY);
  localparam int unsigned PortWidth = $bits(gx_port_e);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  logic     [NumVcs-1:0]                   push;
  logic     [NumVcs-1:0]                   pop;
  logic     [NumVcs-1:0][PayloadWidth-1:0] front_payload;
  logic     [NumVcs-1:0][PayloadWidth-1:0] st_payload;
  gx_port_e [NumVcs-1:0]                   route_q;

  // Per-VC FIFO and state
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    logic     [Depth-1:0][PayloadWidth-1:0] data_q;
    logic     [Depth-1:0]                   head_q;
    logic     [Depth-1:0]                   tail_q;
    ptr_t                                   wr_ptr_q;
    ptr_t                                   rd_ptr_q;
    logic     [Depth-1:0]                   rd_hot_q;
    count_t                                 count_q;
    count_t                                 tails_q;
    logic                                   active_q;
    logic                                   front_head;
    logic                                   tail_in;
    logic                                   tail_out;
    gx_head_t                               front_fields;
    gx_head_t                               next_fields;

    assign push[vc] = in_ctl.valid && (in_ctl.vc == gx_vc_t'(vc));
    assign pop[vc]  = sw_grant_hot[vc];

    // Storage
    always_ff @(posedge clk) begin
      if (push[vc]) begin
        data_q[wr_ptr_q] <= in_payload;
        head_q[wr_ptr_q] <= in_ctl.head;
        tail_q[wr_ptr_q] <= in_ctl.tail;
      end
    end

    // Pointers and occupancy
    // Both next counts are formed before the grant, which then only selects.
    count_t count_stay;
    count_t count_pop;

    assign count_stay = push[vc] ? count_q + 1'b1 : count_q;
    assign count_pop  = push[vc] ? count_q : count_q - 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        rd_hot_q <= Depth'(1);
        count_q  <= '0;
      end else begin
        if (push[vc]) wr_ptr_q <= (wr_ptr_q == ptr_t'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
        if (pop[vc]) begin
          rd_ptr_q <= (rd_ptr_q == ptr_t'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
          rd_hot_q <= {rd_hot_q[Depth-2:0], rd_hot_q[Depth-1]};
        end
        if (pop[vc]) count_q <= count_pop;
        else count_q <= count_stay;
      end
    end

    // Front flit
    assign front_payload[vc] = data_q[rd_ptr_q];
    assign front_fields = front_payload[vc][HeadWidth-1:0];

    always_comb begin
      front_head = 1'b0;
      for (int slot = 0; slot < Depth; slot++) begin
        front_head |= rd_hot_q[slot] && head_q[slot];
      end
    end

    // Registered front state for the allocator
    // The flags and route of the next cycle's front are formed for both outcomes of the
    // grant, from the slot contents after this cycle's write, and the pop only picks one
    // at the end. The allocator then starts from flops instead of a read of the buffer.
    logic     [    Depth-1:0]                next_head;
    logic     [    Depth-1:0]                next_tail;
    logic     [    Depth-1:0][PortWidth-1:0] next_port;
    logic     [    Depth-1:0]                adv_hot;
    logic                                    stay_valid;
    logic                                    stay_head;
    logic                                    stay_tail;
    logic     [PortWidth-1:0]                stay_port;
    logic                                    adv_valid;
    logic                                    adv_head;
    logic                                    adv_tail;
    logic     [PortWidth-1:0]                adv_port;
    gx_port_e                                stay_route;
    gx_port_e                                adv_route;
    logic                                    valid_q;
    logic                                    vc_head_q;
    logic                                    vc_tail_q;
    gx_port_e                                vc_route_q;

    assign adv_hot = {rd_hot_q[Depth-2:0], rd_hot_q[Depth-1]};

    always_comb begin
      stay_head = 1'b0;
      stay_tail = 1'b0;
      stay_port = '0;
      adv_head  = 1'b0;
      adv_tail  = 1'b0;
      adv_port  = '0;
      for (int slot = 0; slot < Depth; slot++) begin
        logic written;
        written = push[vc] && wr_ptr_q == ptr_t'(slot);
        next_head[slot] = written ? in_ctl.head : head_q[slot];
        next_tail[slot] = written ? in_ctl.tail : tail_q[slot];
        next_port[slot] = written ? in_payload[PortWidth-1:0] : data_q[slot][PortWidth-1:0];
        stay_head |= rd_hot_q[slot] && next_head[slot];
        stay_tail |= rd_hot_q[slot] && next_tail[slot];
        stay_port |= next_port[slot] & {PortWidth{rd_hot_q[slot]}};
        adv_head |= adv_hot[slot] && next_head[slot];
        adv_tail |= adv_hot[slot] && next_tail[slot];
        adv_port |= next_port[slot] & {PortWidth{adv_hot[slot]}};
      end
      stay_valid = (count_q != '0) || push[vc];
      adv_valid  = (count_q > count_t'(1)) || push[vc];
      stay_route = (stay_valid && stay_head) ? gx_port_e'(stay_port) : route_q[vc];
      adv_route  = (adv_valid && adv_head) ? gx_port_e'(adv_port) : vc_route_q;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q    <= 1'b0;
        vc_head_q  <= 1'b0;
        vc_tail_q  <= 1'b0;
        vc_route_q <= PortLocal;
      end else if (pop[vc]) begin
        valid_q    <= adv_valid;
        vc_head_q  <= adv_valid && adv_head;
        vc_tail_q  <= adv_valid && adv_tail;
        vc_route_q <= adv_route;
      end else begin
        valid_q    <= stay_valid;
        vc_head_q  <= stay_valid && stay_head;
        vc_tail_q  <= stay_valid && stay_tail;
        vc_route_q <= stay_route;
      end
    end

    assign vc_valid[vc] = valid_q;
    assign vc_head[vc]  = vc_head_q;
    assign vc_tail[vc]  = vc_tail_q;
    assign vc_route[vc] = vc_route_q;

    // Lookahead rewrite of the head
    always_comb begin
      next_fields = front_fields;
      next_fields.port = gx_lookahead_route(MyCoordX, MyCoordY, front_fields.port,
                                            front_fields.dst_x, front_fields.dst_y);
      st_payload[vc] = front_payload[vc];
      if (front_head) st_payload[vc][HeadWidth-1:0] = next_fields;
    end

    // VC state
    assign tail_in  = push[vc] && in_ctl.tail;
    assign tail_out = pop[vc] && vc_tail[vc];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        route_q[vc] <= PortLocal;
        active_q    <= 1'b0;
        tails_q     <= '0;
      end else begin
        if (pop[vc]) route_q[vc] <= vc_route_q;

        if (tail_out) active_q <= 1'b0;
        else if (vc_alloc_grant[vc]) active_q <= 1'b1;

        // A VC holds one packet, so the count is 0 or 1 and is set and cleared
        // like a flag, which keeps an adder off the grant's path
        if (tail_in) tails_q <= count_t'(1);
        else if (tail_out) tails_q <= '0;
      end
    end

    assign vc_active[vc]    = active_q;
    assign vc_tail_held[vc] = (tails_q != '0);

`ifndef SYNTHESIS
    logic open_q;

    // Packet framing as written into the buffer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) open_q <= 1'b0;
      else if (push[vc]) open_q <= !in_ctl.tail;
    end

    a_no_write_full :
    assert property (@(posedge clk) disable iff (!rst_n) push[vc] |-> count_q < count_t'(Depth));
    a_no_pop_empty :
    assert property (@(posedge clk) disable iff (!rst_n) pop[vc] |-> vc_valid[vc]);
    a_body_has_head :
    assert property (@(posedge clk) disable iff (!rst_n) push[vc] && !in_ctl.head |-> open_q);
    a_head_starts_packet :
    assert property (@(posedge clk) disable iff (!rst_n) push[vc] && in_ctl.head |-> !open_q);
    a_pop_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[vc] |-> active_q || (vc_head[vc] && vc_alloc_grant[vc]));
    a_grant_idle_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        vc_alloc_grant[vc] |-> vc_head[vc] && !active_q);
    a_one_tail :
    assert property (@(posedge clk) disable iff (!rst_n) tail_in |-> tails_q == '0 || tail_out);
    a_pop_is_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[vc] == (sw_grant_valid && sw_grant_vc == gx_vc_t'(vc)));
    a_front_valid :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q == (count_q != '0));
    a_front_head :
    assert property (@(posedge clk) disable iff (!rst_n) vc_head_q == (valid_q && front_head));
    a_front_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        vc_route_q == (vc_head_q ? front_fields.port : route_q[vc]));
    a_hot_pointer :
    assert property (@(posedge clk) disable iff (!rst_n) rd_hot_q == Depth'(1) << rd_ptr_q);
`endif
  end

  // Switch traversal register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_ctl  <= '0;
      sw_port <= PortLocal;
    end else begin
      sw_ctl <= '0;
      if (sw_grant_valid) begin
        sw_ctl.valid <= 1'b1;
        sw_ctl.vc    <= sw_grant_vc;
        sw_ctl.head  <= vc_head[sw_grant_vc];
        sw_ctl.tail  <= vc_tail[sw_grant_vc];
        sw_port      <= vc_route[sw_grant_vc];
      end
    end
  end

  // Loaded in every cycle, because the crossbar passes it only beside a valid
  // flit. An enable would hang the output stage's grant on every payload bit.
  always_ff @(posedge clk) begin
    sw_payload <= st_payload[sw_grant_vc];
  end

  // Credit return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_out <= '0;
    else credit_out <= pop;
  end

endmodule

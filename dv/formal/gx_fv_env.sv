// Injector and ejector rules of one node's local port, as assumptions
module gx_fv_env
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  parameter gx_cfg_t Cfg = FvCfg,
  parameter int unsigned Node = 0,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1)
) (
  input logic                    clk,
  input logic                    rst_n,
  input gx_flit_ctl_t            inj_ctl,
  input logic [PayloadWidth-1:0] inj_payload,
  input gx_link_rev_t            inj_rev,
  input gx_flit_ctl_t            ej_ctl,
  input logic [      NumVcs-1:0] ej_credit,
  // router counters behind the local port, for the balance checks
  input logic [NumVcs-1:0][CountWidth-1:0] inj_held,
  input logic [NumVcs-1:0]                 inj_active,
  input logic [NumVcs-1:0]                 inj_tail_held,
  input logic [NumVcs-1:0][4:0]            inj_count,
  input logic [NumVcs-1:0][CountWidth-1:0] ej_credits
);

  localparam int unsigned Depth = Cfg.VcDepth;
  localparam int unsigned FlitCountWidth = $clog2(FvMaxFlits + 1);
  localparam int unsigned LimitWidth = 8;
  localparam gx_coord_t MyX = gx_coord_t'(Node % Cfg.MeshX);
  localparam gx_coord_t MyY = gx_coord_t'(Node / Cfg.MeshX);

  gx_head_t head;
  logic     dest_ok;

  assign head = gx_head_t'(inj_payload);

  always_comb begin
    dest_ok = 1'b0;
    for (int dest = 0; dest < Cfg.MeshX * Cfg.MeshY; dest++) begin
      if (FvDestinations[dest] && head.dst_x == gx_coord_t'(dest % Cfg.MeshX)
          && head.dst_y == gx_coord_t'(dest / Cfg.MeshX)) begin
        dest_ok = 1'b1;
      end
    end
  end

  // Nothing moves during reset
  always_comb begin
    if (!rst_n) begin
      assume (!inj_ctl.valid);
      assume (ej_credit == '0);
    end
  end

  always_comb begin
    if (!FvSources[Node]) assume (!inj_ctl.valid);
  end

  // Only the head's port and destination fields vary
  if (FvQuietData) begin : g_quiet
    gx_head_t routing_only;

    always_comb begin
      routing_only = '0;
      routing_only.port = head.port;
      routing_only.dst_x = head.dst_x;
      routing_only.dst_y = head.dst_y;
    end

    always_comb begin
      if (inj_ctl.valid) begin
        assume (inj_payload == (inj_ctl.head ? PayloadWidth'(routing_only) : '0));
      end
    end
  end

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    logic [    CountWidth-1:0] credits_q;
    logic                      open_q;
    logic [FlitCountWidth-1:0] flits_q;
    logic [    LimitWidth-1:0] idle_q;
    logic [    CountWidth-1:0] held_q;
    logic [    LimitWidth-1:0] stall_q;
    logic                      send;
    logic                      credit_back;
    logic                      arrive;

    assign send        = inj_ctl.valid && (inj_ctl.vc == gx_vc_t'(vc));
    assign credit_back = inj_rev.credit[vc];
    assign arrive      = ej_ctl.valid && (ej_ctl.vc == gx_vc_t'(vc));

    // Injector credits and packet framing
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits_q <= CountWidth'(Depth);
        open_q    <= 1'b0;
        flits_q   <= '0;
        idle_q    <= '0;
      end else begin
        credits_q <= credits_q - CountWidth'(send) + CountWidth'(credit_back);
        if (send) begin
          open_q  <= !inj_ctl.tail;
          flits_q <= inj_ctl.tail ? '0 : flits_q + 1'b1;
        end
        if (open_q && credits_q != '0 && !send) idle_q <= idle_q + 1'b1;
        else idle_q <= '0;
      end
    end

    always_comb begin
      if (rst_n && send) begin
        assume (FvVcs[vc]);
        assume (credits_q != '0);
        assume (inj_ctl.head == !open_q);
        if (inj_ctl.head) begin
          assume (credits_q == CountWidth'(Depth));
          assume (dest_ok);
          assume (head.port == gx_xy_route(MyX, MyY, head.dst_x, head.dst_y));
        end
        if (flits_q == FlitCountWidth'(FvMaxFlits - 1)) assume (inj_ctl.tail);
      end
    end

    // An open packet goes on once it has a credit
    if (FvInjectLimit != 0) begin : g_inject_limit
      always_comb begin
        if (rst_n && open_q && credits_q != '0 && idle_q >= LimitWidth'(FvInjectLimit - 1)) begin
          assume (send);
        end
      end
    end

    // Ejector buffer of Depth flits, one credit per flit consumed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q  <= '0;
        stall_q <= '0;
      end else begin
        held_q <= held_q + CountWidth'(arrive) - CountWidth'(ej_credit[vc]);
        if (held_q != '0 && !ej_credit[vc]) stall_q <= stall_q + 1'b1;
        else stall_q <= '0;
      end
    end

    always_comb begin
      if (rst_n && ej_credit[vc]) assume (held_q != '0);
    end

    // The router's view of the local port agrees with ours
    always_comb begin
      if (rst_n) begin
        a_inject_balance : assert (credits_q + inj_held[vc] + CountWidth'(credit_back)
                                   == CountWidth'(Depth));
        a_inject_framing : assert (open_q == ((inj_held[vc] != '0) ? !inj_tail_held[vc]
                                                                   : inj_active[vc]));
        a_eject_balance : assert (held_q + ej_credits[vc] + CountWidth'(arrive)
                                  == CountWidth'(Depth));
      end
    end

    // Packet length at the source, for the length lemmas inside the mesh
    if (FvChecks[CheckRelease]) begin : g_length
      always_comb begin
        if (rst_n) begin
          a_inject_length : assert (flits_q < FlitCountWidth'(FvMaxFlits));
          a_inject_idle : assert (open_q || flits_q == '0);
          if (open_q) a_inject_count : assert (5'(flits_q) == inj_count[vc]);
        end
      end
    end

    if (FvEjectLimit != 0) begin : g_eject_limit
      always_comb begin
        if (rst_n && held_q != '0 && stall_q >= LimitWidth'(FvEjectLimit - 1)) begin
          assume (ej_credit[vc]);
        end
      end
    end
  end

endmodule

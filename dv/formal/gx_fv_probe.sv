// Probe bound into gx_mesh that gathers router state and runs the selected checkers
module gx_fv_probe
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter logic [7:0] Checks = '0,
  parameter bit Sva = 1'b0,
  parameter logic [NumVcs-1:0] UsedVcs = '1,
  parameter int unsigned CritBound = 0,
  parameter int unsigned BulkBound = 0,
  parameter int unsigned OppositeBound = 0,
  parameter int unsigned OppositeIdle = 0,
  parameter int unsigned CorollaryBound = 0,
  parameter int unsigned MaxFlits = 17,
  parameter int unsigned AnchorTimeout = 2,
  parameter bit AnchorHold = 1'b1,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1),
  localparam int unsigned PtrWidth = (Cfg.VcDepth > 1) ? $clog2(Cfg.VcDepth) : 1
) (
  input logic                                                  clk,
  input logic                                                  rst_n,
  input gx_flit_ctl_t [NumNodes-1:0]                           inj_ctl,
  input gx_link_rev_t [NumNodes-1:0]                           inj_rev,
  input gx_flit_ctl_t [NumNodes-1:0]                           ej_ctl,
  input logic         [NumNodes-1:0][  NumVcs-1:0]             ej_credit,
  input logic         [NumNodes-1:0][NumPorts-1:0]             anchor_en,
  input logic         [AnchorTimeoutWidth-1:0]                 anchor_timeout,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]             router_in_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0] router_in_payload,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]             router_in_rev,
  input gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]             router_out_rev,
  input gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]             link_ctl,
  input logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0] link_payload
);

  // Router state, [node][port] or [node][port][vc]
  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                                xbar_ctl;
  logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0]              xbar_payload;
  gx_link_rev_t [NumNodes-1:0][NumPorts-1:0]                                link_rev;
  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0]                                sw_ctl;
  gx_port_e     [NumNodes-1:0][NumPorts-1:0]                                sw_port;
  logic         [NumNodes-1:0][NumPorts-1:0]                                sw_grant_valid;
  gx_vc_t       [NumNodes-1:0][NumPorts-1:0]                                sw_grant_vc;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                vc_valid;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                vc_head;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                vc_tail;
  gx_port_e     [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                vc_route;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                vc_active;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                vc_tail_held;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                credit_avail;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                vc_owned;
  gx_port_e     [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                vc_owner;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                anchored;
  logic         [NumNodes-1:0][NumPorts-1:0][NumBulkVcs-1:0]                up_anchor;
  logic         [NumNodes-1:0][NumPorts-1:0]                                link_ready;
  logic         [NumNodes-1:0][NumPorts-1:0]                                link_grant;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][CountWidth-1:0] credits;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][CountWidth-1:0] occupancy;

  // Buffer contents and latched state, for the induction lemmas
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][Cfg.VcDepth-1:0] head_flags;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][Cfg.VcDepth-1:0] tail_flags;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][  PtrWidth-1:0] read_ptr;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][  PtrWidth-1:0] write_ptr;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][CountWidth-1:0] tails_held;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][PayloadWidth-1:0] front_payload;
  logic         [NumNodes-1:0][NumPorts-1:0][PayloadWidth-1:0]              sw_payload;
  logic         [NumNodes-1:0][NumPorts-1:0][NumBulkVcs-1:0]                head_sent;
  gx_port_e     [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0]                route_latched;
  logic         [NumNodes-1:0][NumPorts-1:0][    NumVcs-1:0][Cfg.VcDepth-1:0] read_hot;
  logic         [NumNodes-1:0][NumPorts-1:0][NumBulkVcs-1:0]                up_anchor_out;
  logic         [NumNodes-1:0][NumPorts-1:0][AnchorTimeoutWidth-1:0]        stall_count;
  logic         [NumNodes-1:0][NumPorts-1:0]                                anchor_set;

  // Link stage registers, newest first, [node][output port][stage]
  localparam int unsigned StageSlots = (Cfg.LinkStages > 0) ? Cfg.LinkStages : 1;

  gx_flit_ctl_t [NumNodes-1:0][NumPorts-1:0][StageSlots-1:0]                  stage_ctl;
  logic         [NumNodes-1:0][NumPorts-1:0][StageSlots-1:0][PayloadWidth-1:0] stage_payload;
  gx_link_rev_t [NumNodes-1:0][NumPorts-1:0][StageSlots-1:0]                  stage_rev;

  for (genvar node = 0; node < NumNodes; node++) begin : g_node_tap
    assign xbar_ctl[node]       = g_node[node].u_router.xbar_ctl;
    assign xbar_payload[node]   = g_node[node].u_router.xbar_payload;
    assign sw_ctl[node]         = g_node[node].u_router.sw_ctl;
    assign sw_port[node]        = g_node[node].u_router.sw_port;
    assign sw_grant_valid[node] = g_node[node].u_router.sw_grant_valid;
    assign sw_grant_vc[node]    = g_node[node].u_router.sw_grant_vc;
    assign vc_valid[node]       = g_node[node].u_router.vc_valid;
    assign vc_head[node]        = g_node[node].u_router.vc_head;
    assign vc_tail[node]        = g_node[node].u_router.vc_tail;
    assign vc_route[node]       = g_node[node].u_router.vc_route;
    assign vc_active[node]      = g_node[node].u_router.vc_active;
    assign vc_tail_held[node]   = g_node[node].u_router.vc_tail_held;
    assign credit_avail[node]   = g_node[node].u_router.credit_avail;
    assign vc_owned[node]       = g_node[node].u_router.vc_owned;
    assign vc_owner[node]       = g_node[node].u_router.vc_owner;
    assign anchored[node]       = g_node[node].u_router.u_allocator.anchored;
    assign up_anchor[node]      = g_node[node].u_router.u_allocator.sched_up_anchor;
    assign sw_payload[node]     = g_node[node].u_router.sw_payload;
    assign link_grant[node]     = g_node[node].u_router.out_grant_valid;
    assign up_anchor_out[node]  = g_node[node].u_router.u_allocator.up_anchor_req;

    for (genvar port = 0; port < NumPorts; port++) begin : g_port_tap
      assign link_rev[node][port] = g_node[node].u_router.g_out[port].u_output_unit.link_rev;
      assign link_ready[node][port] = |g_node[node].u_router.u_allocator.ready[port];
      if (Cfg.LinkStages > 0 && port != int'(PortLocal)) begin : g_stage_tap
        assign stage_ctl[node][port] =
            g_node[node].u_router.g_out[port].u_output_unit.u_link_pipe.g_regs.ctl_q;
        assign stage_payload[node][port] =
            g_node[node].u_router.g_out[port].u_output_unit.u_link_pipe.g_regs.payload_q;
        assign stage_rev[node][port] =
            g_node[node].u_router.g_out[port].u_output_unit.u_link_pipe.g_regs.rev_q;
      end else begin : g_no_stage
        assign stage_ctl[node][port]     = '0;
        assign stage_payload[node][port] = '0;
        assign stage_rev[node][port]     = '0;
      end

      assign head_sent[node][port] =
          g_node[node].u_router.u_allocator.g_sched[port].u_link_sched.head_sent_q;
      assign stall_count[node][port] =
          g_node[node].u_router.u_allocator.g_sched[port].u_link_sched.stall_count_q;
      assign anchor_set[node][port] =
          g_node[node].u_router.u_allocator.g_sched[port].u_link_sched.anchor_valid_q;
      assign front_payload[node][port] =
          g_node[node].u_router.g_in[port].u_input_unit.front_payload;
      assign route_latched[node][port] = g_node[node].u_router.g_in[port].u_input_unit.route_q;

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_tap
        assign credits[node][port][vc] =
            g_node[node].u_router.g_out[port].u_output_unit.g_vc[vc].credits_q;
        assign occupancy[node][port][vc] =
            g_node[node].u_router.g_in[port].u_input_unit.g_vc[vc].count_q;
        assign head_flags[node][port][vc] =
            g_node[node].u_router.g_in[port].u_input_unit.g_vc[vc].head_q;
        assign tail_flags[node][port][vc] =
            g_node[node].u_router.g_in[port].u_input_unit.g_vc[vc].tail_q;
        assign read_ptr[node][port][vc] =
            g_node[node].u_router.g_in[port].u_input_unit.g_vc[vc].rd_ptr_q;
        assign write_ptr[node][port][vc] =
            g_node[node].u_router.g_in[port].u_input_unit.g_vc[vc].wr_ptr_q;
        assign tails_held[node][port][vc] =
            g_node[node].u_router.g_in[port].u_input_unit.g_vc[vc].tails_q;
        assign read_hot[node][port][vc] =
            g_node[node].u_router.g_in[port].u_input_unit.g_vc[vc].rd_hot_q;
      end
    end
  end

  // Link-level model shared by the checkers
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               sent;
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] rebuilt;
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               out_open_q;
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               out_open;
  gx_port_e [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               packet_in;
  gx_port_e [NumNodes-1:0][NumPorts-1:0]                           source;
  logic     [NumNodes-1:0][NumPorts-1:0]                           source_found;
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               write;
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               pop;
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] held;
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][CountWidth:0] outstanding;
  logic     [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0]               in_open_q;

  gx_fv_model #(
    .Cfg(Cfg)
  ) u_model (
    .clk           (clk),
    .rst_n         (rst_n),
    .xbar_ctl      (xbar_ctl),
    .link_rev      (link_rev),
    .router_in_ctl (router_in_ctl),
    .router_in_rev (router_in_rev),
    .sw_ctl        (sw_ctl),
    .sw_port       (sw_port),
    .sw_grant_valid(sw_grant_valid),
    .sw_grant_vc   (sw_grant_vc),
    .sent          (sent),
    .rebuilt       (rebuilt),
    .out_open_q    (out_open_q),
    .out_open      (out_open),
    .packet_in     (packet_in),
    .source        (source),
    .source_found  (source_found),
    .write         (write),
    .pop           (pop),
    .held          (held),
    .outstanding   (outstanding),
    .in_open_q     (in_open_q)
  );

  // Flits per packet at every input and output, for the length and hold lemmas
  logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][4:0] in_count;
  logic [NumNodes-1:0][NumPorts-1:0][NumVcs-1:0][4:0] out_count;

  gx_fv_count #(
    .Cfg(Cfg)
  ) u_count (
    .clk          (clk),
    .rst_n        (rst_n),
    .xbar_ctl     (xbar_ctl),
    .router_in_ctl(router_in_ctl),
    .in_count     (in_count),
    .out_count    (out_count)
  );

  if (Checks[gx_fv_pkg::CheckCredit]) begin : g_credit
    gx_fv_credit #(
      .Cfg(Cfg)
    ) u_credit (
      .rst_n        (rst_n),
      .sent         (sent),
      .rebuilt      (rebuilt),
      .credits      (credits),
      .credit_avail (credit_avail),
      .write        (write),
      .pop          (pop),
      .held         (held),
      .outstanding  (outstanding),
      .occupancy    (occupancy),
      .router_in_rev(router_in_rev)
    );
  end

  if (Checks[gx_fv_pkg::CheckOwn]) begin : g_own
    gx_fv_own #(
      .Cfg(Cfg)
    ) u_own (
      .rst_n        (rst_n),
      .xbar_ctl     (xbar_ctl),
      .router_in_ctl(router_in_ctl),
      .vc_active    (vc_active),
      .vc_route     (vc_route),
      .vc_owned     (vc_owned),
      .vc_owner     (vc_owner),
      .sent         (sent),
      .rebuilt      (rebuilt),
      .out_open_q   (out_open_q),
      .packet_in    (packet_in),
      .source       (source),
      .source_found (source_found),
      .write        (write),
      .held         (held),
      .in_open_q    (in_open_q)
    );
  end

  if (Checks[gx_fv_pkg::CheckAnchor]) begin : g_anchor
    gx_fv_anchor #(
      .Cfg(Cfg)
    ) u_anchor (
      .clk          (clk),
      .rst_n        (rst_n),
      .anchor_en    (anchor_en),
      .out_open     (out_open),
      .router_in_rev(router_in_rev),
      .vc_tail_held (vc_tail_held),
      .vc_owned     (vc_owned),
      .vc_owner     (vc_owner),
      .anchored     (anchored),
      .up_anchor    (up_anchor),
      .up_anchor_out(up_anchor_out)
    );
  end

  if (Checks[gx_fv_pkg::CheckLink]) begin : g_link
    gx_fv_link #(
      .Cfg(Cfg)
    ) u_link (
      .clk              (clk),
      .rst_n            (rst_n),
      .inj_ctl          (inj_ctl),
      .inj_rev          (inj_rev),
      .ej_ctl           (ej_ctl),
      .ej_credit        (ej_credit),
      .xbar_ctl         (xbar_ctl),
      .xbar_payload     (xbar_payload),
      .link_rev         (link_rev),
      .router_in_ctl    (router_in_ctl),
      .router_in_payload(router_in_payload),
      .router_in_rev    (router_in_rev),
      .sw_ctl           (sw_ctl),
      .sw_port          (sw_port),
      .sw_grant_valid   (sw_grant_valid),
      .sw_grant_vc      (sw_grant_vc)
    );
  end

  if (Checks[gx_fv_pkg::CheckState]) begin : g_state
    gx_fv_state #(
      .Cfg    (Cfg),
      .UsedVcs(UsedVcs)
    ) u_state (
      .rst_n        (rst_n),
      .out_open     (out_open),
      .out_open_q   (out_open_q),
      .in_open_q    (in_open_q),
      .credits      (credits),
      .sent         (sent),
      .packet_in    (packet_in),
      .source       (source),
      .sw_ctl       (sw_ctl),
      .sw_port      (sw_port),
      .sw_payload   (sw_payload),
      .vc_valid     (vc_valid),
      .vc_head      (vc_head),
      .vc_tail      (vc_tail),
      .vc_active    (vc_active),
      .vc_route     (vc_route),
      .route_latched(route_latched),
      .read_hot     (read_hot),
      .vc_tail_held (vc_tail_held),
      .vc_owned     (vc_owned),
      .vc_owner     (vc_owner),
      .occupancy    (occupancy),
      .head_flags   (head_flags),
      .tail_flags   (tail_flags),
      .read_ptr     (read_ptr),
      .write_ptr    (write_ptr),
      .tails_held   (tails_held),
      .front_payload(front_payload),
      .head_sent    (head_sent),
      .rebuilt      (rebuilt),
      .outstanding  (outstanding),
      .stage_ctl    (stage_ctl),
      .stage_payload(stage_payload),
      .stage_rev    (stage_rev)
    );
  end

  if (Checks[gx_fv_pkg::CheckProgress]) begin : g_progress
    gx_fv_progress #(
      .Cfg      (Cfg),
      .CritBound(CritBound),
      .BulkBound(BulkBound)
    ) u_progress (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_grant_valid(sw_grant_valid),
      .sw_grant_vc   (sw_grant_vc),
      .vc_valid      (vc_valid),
      .vc_active     (vc_active),
      .vc_route      (vc_route),
      .credit_avail  (credit_avail)
    );
  end

  if (Checks[gx_fv_pkg::CheckRelease]) begin : g_release
    gx_fv_release #(
      .Cfg     (Cfg),
      .MaxFlits(MaxFlits),
      .Timeout (AnchorTimeout),
      .Hold    (AnchorHold)
    ) u_release (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_count    (in_count),
      .out_count   (out_count),
      .in_open_q   (in_open_q),
      .out_open_q  (out_open_q),
      .packet_in   (packet_in),
      .occupancy   (occupancy),
      .sw_ctl      (sw_ctl),
      .sw_port     (sw_port),
      .pop         (pop),
      .vc_route    (vc_route),
      .vc_valid    (vc_valid),
      .vc_head     (vc_head),
      .vc_active   (vc_active),
      .credit_avail(credit_avail),
      .vc_owner    (vc_owner),
      .anchored    (anchored),
      .anchor_set  (anchor_set),
      .stall_count (stall_count)
    );
  end

  // Shared links: the last hop of the far corner and the link into it from below, or from the
  // west in a single row
  if (Checks[gx_fv_pkg::CheckOpposite]) begin : g_opposite
    localparam int unsigned Dest = NumNodes - 1;
    localparam int unsigned InPort = (Cfg.MeshY > 1) ? PortSouth : PortWest;

    gx_fv_opposite #(
      .Cfg   (Cfg),
      .Dest  (Dest),
      .InPort  (InPort),
      .Bound   (OppositeBound),
      .Idle    (OppositeIdle),
      .MaxFlits(MaxFlits)
    ) u_opposite (
      .clk     (clk),
      .rst_n   (rst_n),
      .ej_ctl    (ej_ctl),
      .link_rev  (link_rev),
      .link_ready(link_ready),
      .link_grant(link_grant),
      .vc_owned(vc_owned),
      .vc_owner(vc_owner),
      .anchored(anchored),
      .sw_ctl    (sw_ctl),
      .sw_port   (sw_port),
      .vc_valid  (vc_valid),
      .vc_active (vc_active),
      .vc_route  (vc_route),
      .write     (write),
      .out_open_q(out_open_q),
      .occupancy (occupancy),
      .out_count (out_count)
    );
  end

  if (CorollaryBound != 0 && !Sva) begin : g_corollary
    gx_fv_corollary #(
      .Cfg  (Cfg),
      .Bound(CorollaryBound)
    ) u_corollary (
      .clk     (clk),
      .rst_n   (rst_n),
      .ej_ctl  (ej_ctl),
      .link_rev(link_rev),
      .vc_owned(vc_owned),
      .vc_owner(vc_owner),
      .anchored(anchored)
    );
  end

  if (Sva) begin : g_sva
    gx_fv_sva #(
      .Cfg          (Cfg),
      .CritBound    (CritBound),
      .BulkBound    (BulkBound),
      .OppositeBound(OppositeBound),
      .CorollaryBound(CorollaryBound),
      .MaxFlits     (MaxFlits)
    ) u_sva (
      .clk              (clk),
      .rst_n            (rst_n),
      .inj_ctl          (inj_ctl),
      .inj_rev          (inj_rev),
      .ej_ctl           (ej_ctl),
      .ej_credit        (ej_credit),
      .anchor_en        (anchor_en),
      .anchor_timeout   (anchor_timeout),
      .router_in_ctl    (router_in_ctl),
      .router_in_payload(router_in_payload),
      .router_in_rev    (router_in_rev),
      .xbar_ctl         (xbar_ctl),
      .xbar_payload     (xbar_payload),
      .link_rev         (link_rev),
      .sw_ctl           (sw_ctl),
      .sw_grant_valid   (sw_grant_valid),
      .sw_grant_vc      (sw_grant_vc),
      .vc_valid         (vc_valid),
      .vc_active        (vc_active),
      .vc_route         (vc_route),
      .vc_tail_held     (vc_tail_held),
      .credit_avail     (credit_avail),
      .vc_owned         (vc_owned),
      .vc_owner         (vc_owner),
      .anchored         (anchored),
      .anchor_set       (anchor_set),
      .up_anchor        (up_anchor),
      .link_ready       (link_ready),
      .link_grant       (link_grant),
      .credits          (credits),
      .occupancy        (occupancy),
      .sent             (sent),
      .rebuilt          (rebuilt),
      .out_open_q       (out_open_q),
      .out_open         (out_open),
      .packet_in        (packet_in),
      .source           (source),
      .source_found     (source_found),
      .write            (write),
      .pop              (pop),
      .held             (held),
      .outstanding      (outstanding),
      .in_open_q        (in_open_q),
      .in_count         (in_count),
      .out_count        (out_count)
    );
  end

endmodule

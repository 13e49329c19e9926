// Proof top: the mesh of gx_fv_pkg with local port rules and the selected checkers
module gx_fv_top
  import gx_pkg::*;
  import gx_fv_pkg::*;
#(
  localparam gx_cfg_t Cfg = FvCfg,
  localparam int unsigned NumNodes = gx_num_nodes(Cfg),
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg),
  localparam int unsigned CountWidth = $clog2(Cfg.VcDepth + 1)
) (
  input logic                                                    clk,
  input logic                                                    reset_request,
  input gx_flit_ctl_t [          NumNodes-1:0]                   inj_ctl,
  input logic         [          NumNodes-1:0][PayloadWidth-1:0] inj_payload,
  input logic         [          NumNodes-1:0][      NumVcs-1:0] ej_credit,
  input logic         [          NumNodes-1:0][    NumPorts-1:0] anchor_en_in,
  input logic         [AnchorTimeoutWidth-1:0]                   anchor_timeout_in
);

  gx_link_rev_t [          NumNodes-1:0]                   inj_rev;
  gx_flit_ctl_t [          NumNodes-1:0]                   ej_ctl;
  logic         [          NumNodes-1:0][PayloadWidth-1:0] ej_payload;
  logic         [          NumNodes-1:0][    NumPorts-1:0] anchor_en;
  logic         [AnchorTimeoutWidth-1:0]                   anchor_timeout;
  logic                                                    rst_n;

  // Reset in the first cycle, and later ones only where the proof allows them
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !(FvResetInTraffic && reset_request);

  // Settings
  assign anchor_en = (FvAnchorEnable < 0) ? anchor_en_in
                                          : {NumNodes * NumPorts{FvAnchorEnable == 1}};

  if (FvAnchorTimeout >= 0) begin : g_fixed_timeout
    assign anchor_timeout = AnchorTimeoutWidth'(FvAnchorTimeout);
  end else begin : g_free_timeout
    assign anchor_timeout = anchor_timeout_in;
  end

  gx_mesh #(
    .Cfg(Cfg)
  ) u_mesh (
    .clk           (clk),
    .rst_n         (rst_n),
    .inj_ctl       (inj_ctl),
    .inj_payload   (inj_payload),
    .inj_rev       (inj_rev),
    .ej_ctl        (ej_ctl),
    .ej_payload    (ej_payload),
    .ej_credit     (ej_credit),
    .anchor_en     (anchor_en),
    .anchor_timeout(anchor_timeout)
  );

  for (genvar node = 0; node < NumNodes; node++) begin : g_env
    logic [NumVcs-1:0][CountWidth-1:0] inj_held;
    logic [NumVcs-1:0][CountWidth-1:0] ej_credits;
    logic [NumVcs-1:0]                 inj_active;
    logic [NumVcs-1:0]                 inj_tail_held;
    logic [NumVcs-1:0][4:0]            inj_count;

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      assign inj_held[vc] =
          u_mesh.g_node[node].u_router.g_in[PortLocal].u_input_unit.g_vc[vc].count_q;
      assign inj_active[vc] = u_mesh.g_node[node].u_router.vc_active[PortLocal][vc];
      assign inj_tail_held[vc] = u_mesh.g_node[node].u_router.vc_tail_held[PortLocal][vc];
      assign inj_count[vc] = u_mesh.u_fv_probe.in_count[node][PortLocal][vc];
      assign ej_credits[vc] =
          u_mesh.g_node[node].u_router.g_out[PortLocal].u_output_unit.g_vc[vc].credits_q;
    end

    gx_fv_env #(
      .Cfg (Cfg),
      .Node(node)
    ) u_env (
      .clk          (clk),
      .rst_n        (rst_n),
      .inj_ctl      (inj_ctl[node]),
      .inj_payload  (inj_payload[node]),
      .inj_rev      (inj_rev[node]),
      .ej_ctl       (ej_ctl[node]),
      .ej_credit    (ej_credit[node]),
      .inj_held     (inj_held),
      .inj_active   (inj_active),
      .inj_tail_held(inj_tail_held),
      .inj_count    (inj_count),
      .ej_credits   (ej_credits)
    );
  end

  // Stage lemmas of the opposite-order case, which read the injector and ejector counters
  if (FvOppositeSplit) begin : g_stages
    logic [NumNodes-1:0][NumVcs-1:0]      inj_open;
    logic [NumNodes-1:0][NumVcs-1:0]      inj_credit;
    logic [NumNodes-1:0][NumVcs-1:0][7:0] inj_idle;

    for (genvar node = 0; node < NumNodes; node++) begin : g_node
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        assign inj_open[node][vc] = g_env[node].u_env.g_vc[vc].open_q;
        assign inj_credit[node][vc] = g_env[node].u_env.g_vc[vc].credits_q != '0;
        assign inj_idle[node][vc] = g_env[node].u_env.g_vc[vc].idle_q;
      end
    end

    gx_fv_stages #(
      .Cfg (Cfg),
      .Idle(FvOppositeIdle)
    ) u_stages (
      .rst_n         (rst_n),
      .armed         (u_mesh.u_fv_probe.g_opposite.u_opposite.armed_q),
      .moved         (u_mesh.u_fv_probe.g_opposite.u_opposite.g_rank.moved),
      .idle          (u_mesh.u_fv_probe.g_opposite.u_opposite.g_rank.idle_q),
      .sw_ctl        (u_mesh.u_fv_probe.sw_ctl),
      .sw_grant_valid(u_mesh.u_fv_probe.sw_grant_valid),
      .vc_valid      (u_mesh.u_fv_probe.vc_valid),
      .vc_active     (u_mesh.u_fv_probe.vc_active),
      .credit_avail  (u_mesh.u_fv_probe.credit_avail),
      .ej_credit     (ej_credit),
      .inj_open      (inj_open),
      .inj_credit    (inj_credit),
      .inj_idle      (inj_idle)
    );
  end

endmodule

bind gx_mesh gx_fv_probe #(
  .Cfg          (Cfg),
  .Checks       (gx_fv_pkg::FvChecks),
  .UsedVcs      (gx_fv_pkg::FvVcs),
  .CritBound    (gx_fv_pkg::FvCritBound),
  .BulkBound    (gx_fv_pkg::FvBulkBound),
  .OppositeBound(gx_fv_pkg::FvOppositeBound),
  .OppositeIdle (gx_fv_pkg::FvOppositeIdle),
  .CorollaryBound(gx_fv_pkg::FvCorollaryBound),
  .MaxFlits     (gx_fv_pkg::FvMaxFlits),
  .AnchorTimeout((gx_fv_pkg::FvAnchorTimeout < 0) ? 0 : gx_fv_pkg::FvAnchorTimeout),
  .AnchorHold   (gx_fv_pkg::FvAnchorTimeout >= 0)
) u_fv_probe (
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
  .router_out_rev   (router_out_rev),
  .link_ctl         (link_ctl),
  .link_payload     (link_payload)
);

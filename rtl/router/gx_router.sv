// Five-port two-stage wormhole router
//
// A flit is allocated in the cycle it sits at the front of its input VC buffer
// and moves into the input port's switch traversal register at the end of that
// cycle. In the next cycle the crossbar drives the register onto the output
// link, so a packet spends two cycles here at zero load. Only the non-local
// output ports carry link stages.
module gx_router
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0,
  localparam int unsigned PayloadWidth = gx_payload_width(Cfg)
) (
  input  logic                                                    clk,
  input  logic                                                    rst_n,
  // links in, [input port]
  input  gx_flit_ctl_t [          NumPorts-1:0]                   in_ctl,
  input  logic         [          NumPorts-1:0][PayloadWidth-1:0] in_payload,
  output gx_link_rev_t [          NumPorts-1:0]                   in_rev,
  // links out, [output port]
  output gx_flit_ctl_t [          NumPorts-1:0]                   out_ctl,
  output logic         [          NumPorts-1:0][PayloadWidth-1:0] out_payload,
  input  gx_link_rev_t [          NumPorts-1:0]                   out_rev,
  // settings
  input  logic         [          NumPorts-1:0]                   anchor_en,
  input  logic         [AnchorTimeoutWidth-1:0]                   anchor_timeout
);

  // Input unit state, [input port]
  logic         [NumPorts-1:0][      NumVcs-1:0] vc_valid;
  logic         [NumPorts-1:0][      NumVcs-1:0] vc_head;
  logic         [NumPorts-1:0][      NumVcs-1:0] vc_tail;
  gx_port_e     [NumPorts-1:0][      NumVcs-1:0] vc_route;
  logic         [NumPorts-1:0][      NumVcs-1:0] vc_active;
  logic         [NumPorts-1:0][      NumVcs-1:0] vc_tail_held;
  logic         [NumPorts-1:0][      NumVcs-1:0] credit_out;
  gx_flit_ctl_t [NumPorts-1:0]                   sw_ctl;
  logic         [NumPorts-1:0][PayloadWidth-1:0] sw_payload;
  gx_port_e     [NumPorts-1:0]                   sw_port;

  // Output unit state, [output port]
  logic         [NumPorts-1:0][      NumVcs-1:0] credit_avail;
  logic         [NumPorts-1:0][      NumVcs-1:0] vc_free;
  logic         [NumPorts-1:0][      NumVcs-1:0] vc_owned;
  gx_port_e     [NumPorts-1:0][      NumVcs-1:0] vc_owner;
  logic         [NumPorts-1:0][  NumBulkVcs-1:0] down_anchor_req;
  gx_flit_ctl_t [NumPorts-1:0]                   xbar_ctl;
  logic         [NumPorts-1:0][PayloadWidth-1:0] xbar_payload;

  // Grants
  logic         [NumPorts-1:0][      NumVcs-1:0] vc_alloc_grant;
  logic         [NumPorts-1:0]                   sw_grant_valid;
  gx_vc_t       [NumPorts-1:0]                   sw_grant_vc;
  logic         [NumPorts-1:0][      NumVcs-1:0] sw_grant_hot;
  logic         [NumPorts-1:0][      NumVcs-1:0] out_vc_alloc;
  gx_port_e     [NumPorts-1:0][      NumVcs-1:0] out_vc_alloc_in;
  logic         [NumPorts-1:0]                   out_grant_valid;
  gx_vc_t       [NumPorts-1:0]                   out_grant_vc;
  gx_port_e     [NumPorts-1:0]                   out_grant_in;
  logic         [NumPorts-1:0]                   out_grant_head;
  logic         [NumPorts-1:0]                   out_grant_tail;
  logic         [NumPorts-1:0][  NumBulkVcs-1:0] up_anchor_req;

  // Input units
  for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in
    gx_input_unit #(
      .Cfg(Cfg),
      .MyX(MyX),
      .MyY(MyY)
    ) u_input_unit (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_ctl        (in_ctl[in_port]),
      .in_payload    (in_payload[in_port]),
      .credit_out    (credit_out[in_port]),
      .vc_valid      (vc_valid[in_port]),
      .vc_head       (vc_head[in_port]),
      .vc_tail       (vc_tail[in_port]),
      .vc_route      (vc_route[in_port]),
      .vc_active     (vc_active[in_port]),
      .vc_tail_held  (vc_tail_held[in_port]),
      .vc_alloc_grant(vc_alloc_grant[in_port]),
      .sw_grant_valid(sw_grant_valid[in_port]),
      .sw_grant_vc   (sw_grant_vc[in_port]),
      .sw_grant_hot  (sw_grant_hot[in_port]),
      .sw_ctl        (sw_ctl[in_port]),
      .sw_payload    (sw_payload[in_port]),
      .sw_port       (sw_port[in_port])
    );

    assign in_rev[in_port].credit     = credit_out[in_port];
    assign in_rev[in_port].anchor_req = up_anchor_req[in_port];
  end

  // Allocation
  gx_allocator #(
    .Cfg(Cfg)
  ) u_allocator (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (vc_valid),
    .in_head         (vc_head),
    .in_tail         (vc_tail),
    .in_route        (vc_route),
    .in_active       (vc_active),
    .in_tail_held    (vc_tail_held),
    .out_credit_avail(credit_avail),
    .out_vc_free     (vc_free),
    .out_vc_owned    (vc_owned),
    .out_vc_owner    (vc_owner),
    .vc_alloc_grant  (vc_alloc_grant),
    .sw_grant_valid  (sw_grant_valid),
    .sw_grant_vc     (sw_grant_vc),
    .sw_grant_hot    (sw_grant_hot),
    .out_vc_alloc    (out_vc_alloc),
    .out_vc_alloc_in (out_vc_alloc_in),
    .out_grant_valid (out_grant_valid),
    .out_grant_vc    (out_grant_vc),
    .out_grant_in    (out_grant_in),
    .out_grant_head  (out_grant_head),
    .out_grant_tail  (out_grant_tail),
    .down_anchor_req (down_anchor_req),
    .up_anchor_req   (up_anchor_req),
    .anchor_en       (anchor_en),
    .anchor_timeout  (anchor_timeout)
  );

  // Switch traversal
  gx_crossbar #(
    .Cfg(Cfg)
  ) u_crossbar (
    .sw_ctl      (sw_ctl),
    .sw_payload  (sw_payload),
    .sw_port     (sw_port),
    .xbar_ctl    (xbar_ctl),
    .xbar_payload(xbar_payload)
  );

  // Output units
  for (genvar out_port = 0; out_port < NumPorts; out_port++) begin : g_out
    localparam int unsigned Stages = (out_port == int'(PortLocal)) ? 0 : Cfg.LinkStages;

    gx_output_unit #(
      .Cfg   (Cfg),
      .Stages(Stages)
    ) u_output_unit (
      .clk            (clk),
      .rst_n          (rst_n),
      .xbar_ctl       (xbar_ctl[out_port]),
      .xbar_payload   (xbar_payload[out_port]),
      .out_ctl        (out_ctl[out_port]),
      .out_payload    (out_payload[out_port]),
      .out_rev        (out_rev[out_port]),
      .vc_alloc       (out_vc_alloc[out_port]),
      .vc_alloc_in    (out_vc_alloc_in[out_port]),
      .grant_valid    (out_grant_valid[out_port]),
      .grant_vc       (out_grant_vc[out_port]),
      .grant_tail     (out_grant_tail[out_port]),
      .credit_avail   (credit_avail[out_port]),
      .vc_free        (vc_free[out_port]),
      .vc_owned       (vc_owned[out_port]),
      .vc_owner       (vc_owner[out_port]),
      .down_anchor_req(down_anchor_req[out_port])
    );
  end

`ifndef SYNTHESIS
  for (genvar out_port = 0; out_port < NumPorts; out_port++) begin : g_out_sva
    logic [NumPorts-1:0] select;

    for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_from
      assign select[in_port] = sw_ctl[in_port].valid && (sw_port[in_port] == gx_port_e'(out_port));
    end

    // At most one switch traversal register per output
    a_xbar_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select));

    // Output grant is an input grant of the same VC and flit
    a_grant_matches_input :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_grant_valid[out_port] |-> sw_grant_valid[out_grant_in[out_port]]
        && sw_grant_vc[out_grant_in[out_port]] == out_grant_vc[out_port]
        && vc_route[out_grant_in[out_port]][out_grant_vc[out_port]] == gx_port_e'(out_port)
        && vc_head[out_grant_in[out_port]][out_grant_vc[out_port]] == out_grant_head[out_port]
        && vc_tail[out_grant_in[out_port]][out_grant_vc[out_port]] == out_grant_tail[out_port]);

    // Only the owner's tail releases an output VC
    a_release_by_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_grant_valid[out_port] && out_grant_tail[out_port]
        |-> (vc_owned[out_port][out_grant_vc[out_port]]
             && vc_owner[out_port][out_grant_vc[out_port]] == out_grant_in[out_port])
        || (out_vc_alloc[out_port][out_grant_vc[out_port]]
            && out_vc_alloc_in[out_port][out_grant_vc[out_port]] == out_grant_in[out_port]));

    // Body flits follow the owner
    a_grant_by_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_grant_valid[out_port] && !out_grant_head[out_port]
        |-> vc_owned[out_port][out_grant_vc[out_port]]
        && vc_owner[out_port][out_grant_vc[out_port]] == out_grant_in[out_port]);

    // VC allocation matches an input VC grant
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      a_alloc_granted :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_vc_alloc[out_port][vc] |-> vc_alloc_grant[out_vc_alloc_in[out_port][vc]][vc]);
    end
  end

  for (genvar in_port = 0; in_port < NumPorts; in_port++) begin : g_in_sva
    logic [NumPorts-1:0] granted_at;
    logic                granted_once;

    for (genvar out_port = 0; out_port < NumPorts; out_port++) begin : g_at
      assign granted_at[out_port] = out_grant_valid[out_port]
                                    && (out_grant_in[out_port] == gx_port_e'(in_port));
    end

    // An input grant comes from exactly one output
    assign granted_once = $onehot(granted_at);

    a_input_grant_once :
    assert property (@(posedge clk) disable iff (!rst_n) sw_grant_valid[in_port] |-> granted_once);
    a_no_stray_output_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        !sw_grant_valid[in_port] |-> granted_at == '0);

    // A VC grant goes to a head routed to an output VC that records it
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      a_alloc_recorded :
      assert property (@(posedge clk) disable iff (!rst_n)
          vc_alloc_grant[in_port][vc] |-> out_vc_alloc[vc_route[in_port][vc]][vc]
          && out_vc_alloc_in[vc_route[in_port][vc]][vc] == gx_port_e'(in_port));
    end
  end
`endif

endmodule

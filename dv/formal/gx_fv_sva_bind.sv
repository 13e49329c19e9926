// Concurrent mesh assertions for the simulator, bound into every gx_mesh
bind gx_mesh gx_fv_probe #(
  .Cfg      (Cfg),
  .Sva      (1'b1),
  .CritBound(4)
) u_fv_sva_probe (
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

dv/formal/gx_fv_pkg.sv
dv/formal/gx_fv_model.sv
dv/formal/gx_fv_count.sv
dv/formal/gx_fv_credit.sv
dv/formal/gx_fv_own.sv
dv/formal/gx_fv_anchor.sv
dv/formal/gx_fv_link.sv
dv/formal/gx_fv_state.sv
dv/formal/gx_fv_release.sv
dv/formal/gx_fv_progress.sv
dv/formal/gx_fv_opposite.sv
dv/formal/gx_fv_corollary.sv
dv/formal/gx_fv_sva.sv
dv/formal/gx_fv_probe.sv
dv/formal/gx_fv_sva_bind.sv

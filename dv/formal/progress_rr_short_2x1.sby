# Bulk flits forwarded within 5 cycles without anchoring or critical traffic, packets of at most 2 flits, on the 2x1 mesh, by k-induction
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
# The test flit is narrower than the head that the input unit selects, so the range warning is off.
read_slang -Wno-range-oob --top gx_fv_top -D GX_FV_MESH_X=2 -D GX_FV_MESH_Y=1 -D GX_FV_CHECKS=8'hdf -D GX_FV_MAX_FLITS=2 -D GX_FV_QUIET_DATA=1 -D GX_FV_CRIT_BOUND=4 -D GX_FV_BULK_BOUND=5 -D GX_FV_VCS=4'b1010 -D GX_FV_ANCHOR_EN=0 gx_pkg.sv gx_link_pipe.sv gx_input_unit.sv gx_link_sched.sv gx_allocator.sv gx_crossbar.sv gx_output_unit.sv gx_router.sv gx_mesh.sv gx_fv_pkg.sv gx_fv_env.sv gx_fv_model.sv gx_fv_count.sv gx_fv_credit.sv gx_fv_own.sv gx_fv_anchor.sv gx_fv_link.sv gx_fv_state.sv gx_fv_release.sv gx_fv_progress.sv gx_fv_opposite.sv gx_fv_corollary.sv gx_fv_sva.sv gx_fv_probe.sv gx_fv_stages.sv gx_fv_top.sv
prep -top gx_fv_top

[files]
rtl/pkg/gx_pkg.sv
rtl/router/gx_link_pipe.sv
rtl/router/gx_input_unit.sv
rtl/router/gx_link_sched.sv
rtl/router/gx_allocator.sv
rtl/router/gx_crossbar.sv
rtl/router/gx_output_unit.sv
rtl/router/gx_router.sv
rtl/mesh/gx_mesh.sv
dv/formal/gx_fv_pkg.sv
dv/formal/gx_fv_env.sv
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
dv/formal/gx_fv_stages.sv
dv/formal/gx_fv_top.sv

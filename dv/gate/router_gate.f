rtl/pkg/gx_pkg.sv
rtl/router/gx_link_pipe.sv
rtl/router/gx_input_unit.sv
rtl/router/gx_link_sched.sv
rtl/router/gx_allocator.sv
rtl/router/gx_crossbar.sv
rtl/router/gx_output_unit.sv
build/gate/gx_router_rtl.sv
rtl/mesh/gx_mesh.sv
dv/gate/gx_gate_known.sv
dv/gate/gx_router_gate.sv
build/pnr/router/flow/results/asap7/router/base/6_final.v
dv/mesh/gx_mesh_tb.sv

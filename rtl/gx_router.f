rtl/pkg/gx_pkg.sv
rtl/router/gx_link_pipe.sv
rtl/router/gx_input_unit.sv
rtl/router/gx_link_sched.sv
rtl/router/gx_allocator.sv
rtl/router/gx_crossbar.sv
rtl/router/gx_output_unit.sv
rtl/router/gx_router.sv

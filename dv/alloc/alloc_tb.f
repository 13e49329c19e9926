rtl/pkg/gx_pkg.sv
rtl/router/gx_link_sched.sv
rtl/router/gx_allocator.sv
dv/alloc/gx_alloc_env_pkg.sv
dv/alloc/gx_alloc_tb.sv
dv/alloc/alloc_ref.c

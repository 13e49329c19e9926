rtl/pkg/gx_pkg.sv
rtl/ni/gx_local_link.sv

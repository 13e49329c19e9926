-f rtl/gx_local_link.f
dv/local_link/gx_local_link_tb.sv

-f rtl/gx_mesh.f
dv/anchor/gx_anchor_ref_pkg.sv
dv/anchor/gx_link_attrib_pkg.sv
dv/anchor/gx_anchor_tb.sv

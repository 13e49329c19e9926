-f rtl/gx_mesh.f
dv/mesh/gx_mesh_tb.sv

-f rtl/gx_router.f
rtl/mesh/gx_mesh.sv

-f rtl/gx_common.f
-f rtl/gx_mesh.f
dv/lint/gx_lint_mesh.sv

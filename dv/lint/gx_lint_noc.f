-f rtl/gx_noc.f
dv/lint/gx_lint_noc.sv

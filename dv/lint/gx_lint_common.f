-f rtl/gx_common.f
dv/lint/gx_lint_common.sv

-f rtl/gx_noc.f
-f dv/models/models.f
dv/top/gx_tb_axi_check.sv
dv/reset/gx_reset_pkg.sv
dv/reset/gx_reset_manager.sv
dv/reset/gx_reset_subordinate.sv
dv/reset/gx_reset_pair.sv
dv/reset/gx_reset_tb.sv

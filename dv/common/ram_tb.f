-f rtl/gx_common.f
-f dv/models/models.f
dv/common/gx_ram_check.sv
dv/common/gx_ram_tb.sv

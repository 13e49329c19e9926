-f rtl/gx_common.f
dv/common/gx_sync_tb.sv

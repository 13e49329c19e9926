-f rtl/gx_common.f
dv/common/gx_load_buf_tb.sv

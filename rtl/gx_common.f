rtl/common/gx_ram_1r1w.sv
rtl/common/gx_sync.sv
rtl/common/gx_rst_sync.sv
rtl/common/gx_fifo.sv
rtl/common/gx_head_buf.sv
rtl/common/gx_load_buf.sv
rtl/common/gx_live_sample.sv

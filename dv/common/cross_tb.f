rtl/pkg/gx_pkg.sv
-f rtl/gx_common.f
rtl/conv/gx_async_fifo.sv
rtl/conv/gx_conv_gate.sv
rtl/conv/gx_conv_cross.sv
dv/common/gx_cross_tb.sv

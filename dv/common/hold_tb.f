rtl/conv/gx_conv_hold.sv
dv/common/gx_hold_tb.sv

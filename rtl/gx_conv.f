rtl/pkg/gx_pkg.sv
rtl/pkg/gx_axi_pkg.sv
-f rtl/gx_common.f
rtl/conv/gx_conv_pkg.sv
rtl/conv/gx_conv_walk.sv
rtl/conv/gx_conv_track.sv
rtl/conv/gx_conv_wconv.sv
rtl/conv/gx_conv_rconv.sv
rtl/conv/gx_async_fifo.sv
rtl/conv/gx_conv_cross.sv
rtl/conv/gx_conv_gate.sv
rtl/conv/gx_conv_owed.sv
rtl/conv/gx_conv_tgt_owe.sv
rtl/conv/gx_conv_tgt_stage.sv
rtl/conv/gx_conv_tgt_answer.sv
rtl/conv/gx_conv_tgt_shape.sv
rtl/conv/gx_conv_init_owe.sv
rtl/conv/gx_conv_init.sv
rtl/conv/gx_conv_tgt.sv

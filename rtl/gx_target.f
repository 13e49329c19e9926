rtl/pkg/gx_pkg.sv
rtl/pkg/gx_axi_pkg.sv
rtl/conv/gx_conv_pkg.sv
rtl/ni/gx_tgt_pkg.sv
-f rtl/gx_common.f
rtl/ni/gx_tgt_idtable.sv
rtl/ni/gx_tgt_ring.sv
rtl/ni/gx_tgt_queue.sv
rtl/ni/gx_tgt_stream.sv
rtl/ni/gx_tgt_inject.sv
rtl/ni/gx_tgt_build.sv
rtl/ni/gx_tgt_wr.sv
rtl/ni/gx_tgt_req.sv
rtl/ni/gx_tgt_rsp.sv
rtl/ni/gx_target.sv

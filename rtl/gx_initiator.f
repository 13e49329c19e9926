rtl/pkg/gx_pkg.sv
rtl/pkg/gx_axi_pkg.sv
-f rtl/gx_common.f
rtl/ni/gx_init_decode.sv
rtl/ni/gx_init_idmap.sv
rtl/ni/gx_init_split_init.sv
rtl/ni/gx_init_split.sv
rtl/ni/gx_init_read.sv
rtl/ni/gx_init_wseq.sv
rtl/ni/gx_init_wstage.sv
rtl/ni/gx_init_qos.sv
rtl/ni/gx_init_inject.sv
rtl/ni/gx_initiator.sv

rtl/pkg/gx_pkg.sv
rtl/pkg/gx_axi_pkg.sv
rtl/common/gx_ram_1r1w.sv
rtl/ni/gx_tgt_fifo.sv
rtl/ni/gx_tgt_idtable.sv
rtl/ni/gx_tgt_ring.sv
rtl/ni/gx_tgt_stream.sv
rtl/ni/gx_tgt_inject.sv
rtl/ni/gx_tgt_req.sv
rtl/ni/gx_tgt_rsp.sv
rtl/ni/gx_target.sv

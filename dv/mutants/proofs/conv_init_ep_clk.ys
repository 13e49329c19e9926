# Mutant m065: a mesh-clock initiator converter leaves its port clock input
# without a load, so what the tile drives on it cannot matter
read_slang rtl/common/gx_ram_1r1w.sv rtl/common/gx_sync.sv rtl/common/gx_rst_sync.sv rtl/common/gx_fifo.sv rtl/common/gx_head_buf.sv rtl/common/gx_load_buf.sv rtl/common/gx_live_sample.sv rtl/pkg/gx_pkg.sv rtl/pkg/gx_axi_pkg.sv rtl/conv/gx_conv_pkg.sv rtl/conv/gx_conv_walk.sv rtl/conv/gx_conv_track.sv rtl/conv/gx_conv_wconv.sv rtl/conv/gx_conv_rconv.sv rtl/conv/gx_async_fifo.sv rtl/conv/gx_conv_cross.sv rtl/conv/gx_conv_gate.sv rtl/conv/gx_conv_owed.sv rtl/conv/gx_conv_tgt_owe.sv rtl/conv/gx_conv_init_owe.sv rtl/conv/gx_conv_init.sv rtl/conv/gx_conv_tgt.sv --top gx_conv_init -G Async=0
prep -flatten -top gx_conv_init
opt_clean -purge
select -assert-none w:ep_clk %co c:* %i
select -assert-any w:clk %co c:* %i

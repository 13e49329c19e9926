# Mutant m045: the port reset term of ARREADY is redundant, because the
# converter's own ARREADY is already low in reset, at both clockings
[tasks]
same_clock
async

[options]
mode prove
depth 4
multiclock on

[engines]
smtbmc bitwuzla

[script]
same_clock: read_slang gx_ram_1r1w.sv gx_sync.sv gx_rst_sync.sv gx_fifo.sv gx_head_buf.sv gx_load_buf.sv gx_live_sample.sv gx_pkg.sv gx_axi_pkg.sv gx_conv_pkg.sv gx_conv_walk.sv gx_conv_track.sv gx_conv_wconv.sv gx_conv_rconv.sv gx_async_fifo.sv gx_conv_cross.sv gx_conv_gate.sv gx_conv_owed.sv gx_conv_tgt_owe.sv gx_conv_init_owe.sv gx_conv_init.sv gx_conv_tgt.sv conv_init_ar_ready.sv --top gx_conv_init_ar_ready -G Async=0
async: read_slang gx_ram_1r1w.sv gx_sync.sv gx_rst_sync.sv gx_fifo.sv gx_head_buf.sv gx_load_buf.sv gx_live_sample.sv gx_pkg.sv gx_axi_pkg.sv gx_conv_pkg.sv gx_conv_walk.sv gx_conv_track.sv gx_conv_wconv.sv gx_conv_rconv.sv gx_async_fifo.sv gx_conv_cross.sv gx_conv_gate.sv gx_conv_owed.sv gx_conv_tgt_owe.sv gx_conv_init_owe.sv gx_conv_init.sv gx_conv_tgt.sv conv_init_ar_ready.sv --top gx_conv_init_ar_ready -G Async=1
prep -top gx_conv_init_ar_ready
async2sync

[files]
rtl/common/gx_ram_1r1w.sv
rtl/common/gx_sync.sv
rtl/common/gx_rst_sync.sv
rtl/common/gx_fifo.sv
rtl/common/gx_head_buf.sv
rtl/common/gx_load_buf.sv
rtl/common/gx_live_sample.sv
rtl/pkg/gx_pkg.sv
rtl/pkg/gx_axi_pkg.sv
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
rtl/conv/gx_conv_init_owe.sv
rtl/conv/gx_conv_init.sv
rtl/conv/gx_conv_tgt.sv
dv/mutants/proofs/conv_init_ar_ready.sv

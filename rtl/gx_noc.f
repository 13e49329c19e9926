rtl/pkg/gx_pkg.sv
rtl/pkg/gx_axi_pkg.sv
rtl/conv/gx_conv_pkg.sv
rtl/ni/gx_tgt_pkg.sv
rtl/common/gx_ram_1r1w.sv
rtl/common/gx_sync.sv
rtl/common/gx_rst_sync.sv
rtl/common/gx_fifo.sv
rtl/common/gx_head_buf.sv
rtl/common/gx_load_buf.sv
rtl/common/gx_live_sample.sv
rtl/router/gx_link_pipe.sv
rtl/router/gx_input_unit.sv
rtl/router/gx_link_sched.sv
rtl/router/gx_allocator.sv
rtl/router/gx_crossbar.sv
rtl/router/gx_output_unit.sv
rtl/router/gx_router.sv
rtl/mesh/gx_mesh.sv
rtl/ni/gx_rob_pick.sv
rtl/ni/gx_rob_free.sv
rtl/ni/gx_rob_tags.sv
rtl/ni/gx_rob_store.sv
rtl/ni/gx_rob_rchan.sv
rtl/ni/gx_rob_bchan.sv
rtl/ni/gx_rob_room.sv
rtl/ni/gx_rob.sv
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
rtl/ni/gx_local_link.sv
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
rtl/cfg/gx_cfg_err.sv
rtl/cfg/gx_cfg_regs.sv
rtl/cfg/gx_cfg_lat.sv
rtl/top/gx_tile.sv
rtl/top/gx_noc.sv

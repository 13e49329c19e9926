# R and B stages of a mesh-clock target port against beats cut by the port reset, by pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top gx_cut_tgt_stage_top gx_conv_tgt_stage_torn.sv gx_conv_tgt_stage_ev.v gx_cut_port.sv gx_cut_ref.sv gx_cut_tgt_stage_top.sv
prep -top gx_cut_tgt_stage_top
setundef -anyseq

[files]
build/formal/cut/gx_conv_tgt_stage_torn.sv
build/formal/cut/gx_conv_tgt_stage_ev.v
dv/formal/cut/gx_cut_port.sv
dv/formal/cut/gx_cut_ref.sv
dv/formal/cut/gx_cut_tgt_stage_top.sv

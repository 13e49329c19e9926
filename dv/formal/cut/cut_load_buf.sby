# Input buffer of a mesh-clock port against handshakes cut by the port reset, by pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top gx_cut_load_buf_top gx_load_buf_torn.sv gx_load_buf_ev.v gx_cut_port.sv gx_cut_ref.sv gx_cut_load_buf_top.sv
prep -top gx_cut_load_buf_top
setundef -anyseq

[files]
build/formal/cut/gx_load_buf_torn.sv
build/formal/cut/gx_load_buf_ev.v
dv/formal/cut/gx_cut_port.sv
dv/formal/cut/gx_cut_ref.sv
dv/formal/cut/gx_cut_load_buf_top.sv

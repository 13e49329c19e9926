rtl/pkg/gx_pkg.sv
dv/gate/gx_gate_known.sv
dv/gate/gx_local_link_gate.sv
build/pnr/local_link/flow/results/asap7/local_link/base/6_final.v
dv/local_link/gx_local_link_tb.sv

+incdir+dv/top
+incdir+dv/gate
rtl/pkg/gx_pkg.sv
rtl/pkg/gx_axi_pkg.sv
-f dv/models/models.f
dv/gate/gx_noc_gate.sv
build/synth/small/gx_noc_small.v
dv/top/gx_tb_pkg.sv
dv/top/gx_tb_axi_check.sv
dv/top/gx_tb_manager.sv
dv/top/gx_tb_subordinate.sv
dv/top/gx_noc_tb.sv

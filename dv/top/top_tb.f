+incdir+dv/top
-f rtl/gx_noc.f
-f dv/models/models.f
+incdir+dv/top
dv/top/gx_tb_pkg.sv
dv/top/gx_tb_axi_check.sv
dv/top/gx_tb_vc_monitor.sv
dv/top/gx_tb_manager.sv
dv/top/gx_tb_subordinate.sv
+incdir+dv/top
dv/anchor/gx_link_attrib_pkg.sv
dv/top/gx_noc_tb.sv

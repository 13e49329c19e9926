-f dv/top/top_tb.f
dv/top/gx_tb_comb_check.sv

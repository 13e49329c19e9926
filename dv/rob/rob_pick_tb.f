rtl/ni/gx_rob_pick.sv
dv/rob/gx_rob_pick_tb.sv

+incdir+dv/rob
-f rtl/gx_rob.f
-f dv/models/models.f
dv/rob/gx_rob_tb.sv

+incdir+dv/rob
-f rtl/gx_initiator.f
rtl/ni/gx_rob_pick.sv
rtl/ni/gx_rob_free.sv
rtl/ni/gx_rob_tags.sv
rtl/ni/gx_rob_store.sv
rtl/ni/gx_rob_rchan.sv
rtl/ni/gx_rob_bchan.sv
rtl/ni/gx_rob_room.sv
rtl/ni/gx_rob.sv
-f dv/models/models.f
dv/rob/gx_init_rob_tb.sv

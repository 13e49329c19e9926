rtl/pkg/gx_pkg.sv
-f rtl/gx_common.f
rtl/ni/gx_rob_pick.sv
rtl/ni/gx_rob_free.sv
rtl/ni/gx_rob_tags.sv
rtl/ni/gx_rob_store.sv
rtl/ni/gx_rob_rchan.sv
rtl/ni/gx_rob_bchan.sv
rtl/ni/gx_rob_room.sv
rtl/ni/gx_rob.sv

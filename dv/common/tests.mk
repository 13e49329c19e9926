# RAM wrapper and synchronizers
TESTS += common_ram_s1 common_ram_s2 common_sync_s1

test-common_ram_s1:
	$(call gx_sim,common_ram_s1,dv/common/ram_tb.f,gx_ram_tb,1)

test-common_ram_s2:
	$(call gx_sim,common_ram_s2,dv/common/ram_tb.f,gx_ram_tb,2)

# Load buffer against port resets that fall just after a load
TESTS += common_load_buf
test-common_load_buf:
	$(call gx_sim,common_load_buf,dv/common/load_buf_tb.f,gx_load_buf_tb,3)

test-common_sync_s1:
	$(call gx_sim,common_sync_s1,dv/common/sync_tb.f,gx_sync_tb,1)

# Target-side clock crossing, port resets with responses still inside
TESTS += common_cross
test-common_cross:
	$(call gx_sim,common_cross,dv/common/cross_tb.f,gx_cross_tb,5)

# The same at a port clock of about half and twice the mesh clock, with every reset falling late in
# the port cycle after the last beat
TESTS += common_cross_half common_cross_twice
test-common_cross_half:
	$(call gx_sim,common_cross_half,dv/common/cross_tb.f,gx_cross_tb,6,+ep_half=9.97 +late_cut)

test-common_cross_twice:
	$(call gx_sim,common_cross_twice,dv/common/cross_tb.f,gx_cross_tb,8,+ep_half=2.51 +late_cut)

# APB access lengths of the configuration unit, and setups lost in or right after a reset
TESTS += common_cfg
test-common_cfg:
	$(call gx_sim,common_cfg,dv/common/cfg_tb.f,gx_cfg_tb,7)

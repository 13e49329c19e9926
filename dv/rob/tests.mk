# Reorder buffer against its C reference model

# $(call rob_sim,NAME,SEED,TEST,EXTRA)
rob_sim = $(call gx_sim,$(1),dv/rob/rob_tb.f,gx_rob_tb,$(2),dv/rob/rob_ref.c +test=$(3) $(4))

ROB_TESTS := \
  rob_small_random \
  rob_large_random \
  rob_ooo \
  rob_full \
  rob_full_large \
  rob_r6 \
  rob_r6_large \
  rob_decerr \
  rob_beat_err \
  rob_crit_reserve \
  rob_crit_reserve_large \
  rob_reset \
  rob_reset_large \
  rob_latency \
  rob_latency_large \
  rob_axi \
  rob_fast \
  rob_fast_large

TESTS += $(ROB_TESTS)
.PHONY: $(addprefix test-,$(ROB_TESTS))

# Long random runs on both builds
test-rob_small_random:
	$(call rob_sim,rob_small_random,1,random,+reads=12000 +writes=6000)
test-rob_large_random:
	$(call rob_sim,rob_large_random,2,random,+define+GX_LARGE +reads=20000 +writes=10000)

# Directed cases, then random traffic in the same setting
test-rob_ooo:
	$(call rob_sim,rob_ooo,3,ooo)
test-rob_full:
	$(call rob_sim,rob_full,4,full)
test-rob_full_large:
	$(call rob_sim,rob_full_large,5,full,+define+GX_LARGE)
test-rob_r6:
	$(call rob_sim,rob_r6,6,r6)
test-rob_r6_large:
	$(call rob_sim,rob_r6_large,7,r6,+define+GX_LARGE)
test-rob_decerr:
	$(call rob_sim,rob_decerr,8,decerr)
test-rob_beat_err:
	$(call rob_sim,rob_beat_err,9,beat_err)
test-rob_crit_reserve:
	$(call rob_sim,rob_crit_reserve,10,crit_reserve)
test-rob_crit_reserve_large:
	$(call rob_sim,rob_crit_reserve_large,11,crit_reserve,+define+GX_LARGE)
test-rob_reset:
	$(call rob_sim,rob_reset,12,reset)
test-rob_reset_large:
	$(call rob_sim,rob_reset_large,13,reset,+define+GX_LARGE)
test-rob_latency:
	$(call rob_sim,rob_latency,14,latency)
test-rob_latency_large:
	$(call rob_sim,rob_latency_large,15,latency,+define+GX_LARGE)
test-rob_axi:
	$(call rob_sim,rob_axi,16,axi)
test-rob_fast:
	$(call rob_sim,rob_fast,19,fast)
test-rob_fast_large:
	$(call rob_sim,rob_fast_large,20,fast,+define+GX_LARGE)

# Round-robin tag pick alone, grants held and taken at random
TESTS += rob_pick
.PHONY: test-rob_pick
test-rob_pick:
	$(call gx_sim,rob_pick,dv/rob/rob_pick_tb.f,gx_rob_pick_tb,17)

# Initiator and reorder buffer together: a split critical read whose later packet is
# refused while the later packets of a split bulk read must still be requested
TESTS += init_rob_split_pair
.PHONY: test-init_rob_split_pair
test-init_rob_split_pair:
	$(call gx_sim,init_rob_split_pair,dv/rob/init_rob_tb.f,gx_init_rob_tb,18,dv/rob/rob_ref.c +test=split_pair)

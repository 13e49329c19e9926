# Target network interface

# $(call target_sim,NAME,SEED,TEST,EXTRA)
target_sim = $(call gx_sim,$(1),dv/target/target_tb.f,gx_target_tb,$(2),+test=$(3) $(4))

TARGET_LARGE := +define+GX_LARGE

TARGET_TESTS := \
  target_small_random \
  target_large_random \
  target_small_port64 \
  target_large_port64 \
  target_large_port128 \
  target_zero_load \
  target_zero_load_large \
  target_crit_first \
  target_crit_first_large \
  target_merge \
  target_merge_large \
  target_retid_full \
  target_retid_full_large \
  target_retid_hold \
  target_retid_hold_large \
  target_staging_full \
  target_staging_full_large \
  target_reset \
  target_reset_large \
  target_errors \
  target_errors_large \
  target_crit_during_bulk_w \
  target_crit_during_bulk_w_large \
  target_crit_staging \
  target_crit_staging_large \
  target_crit_read_order \
  target_crit_read_order_large \
  target_port_reset_writes \
  target_port_reset_writes_large \
  target_w_before_aw \
  target_w_before_aw_large \
  target_read_rate_large

TESTS += $(TARGET_TESTS)
.PHONY: $(addprefix test-,$(TARGET_TESTS))

# Random traffic from every node, on ports at least as wide as the flit
test-target_small_random:
	$(call target_sim,target_small_random,1,random,+bursts=800)
test-target_large_random:
	$(call target_sim,target_large_random,2,random,$(TARGET_LARGE) +bursts=600)

# Random traffic on ports narrower than the network beat
test-target_small_port64:
	$(call target_sim,target_small_port64,3,random,+define+GX_TGT_X=1 +define+GX_TGT_Y=1 +bursts=500)
test-target_large_port64:
	$(call target_sim,target_large_port64,4,random,$(TARGET_LARGE) +define+GX_TGT_X=0 +define+GX_TGT_Y=0 +bursts=400)
test-target_large_port128:
	$(call target_sim,target_large_port128,5,random,$(TARGET_LARGE) +define+GX_TGT_X=1 +define+GX_TGT_Y=0 +bursts=400)

# Directed cases, most followed by random traffic in the same setting
test-target_zero_load:
	$(call target_sim,target_zero_load,6,zero_load)
test-target_zero_load_large:
	$(call target_sim,target_zero_load_large,7,zero_load,$(TARGET_LARGE))
test-target_crit_first:
	$(call target_sim,target_crit_first,8,crit_first)
test-target_crit_first_large:
	$(call target_sim,target_crit_first_large,9,crit_first,$(TARGET_LARGE))
test-target_merge:
	$(call target_sim,target_merge,10,merge)
test-target_merge_large:
	$(call target_sim,target_merge_large,11,merge,$(TARGET_LARGE))
test-target_retid_full:
	$(call target_sim,target_retid_full,12,retid_full)
test-target_retid_full_large:
	$(call target_sim,target_retid_full_large,13,retid_full,$(TARGET_LARGE))
test-target_retid_hold:
	$(call target_sim,target_retid_hold,14,retid_hold)
test-target_retid_hold_large:
	$(call target_sim,target_retid_hold_large,15,retid_hold,$(TARGET_LARGE))
test-target_staging_full:
	$(call target_sim,target_staging_full,16,staging_full)
test-target_staging_full_large:
	$(call target_sim,target_staging_full_large,17,staging_full,$(TARGET_LARGE))
test-target_reset:
	$(call target_sim,target_reset,18,reset)
test-target_reset_large:
	$(call target_sim,target_reset_large,19,reset,$(TARGET_LARGE))
test-target_errors:
	$(call target_sim,target_errors,20,errors)
test-target_errors_large:
	$(call target_sim,target_errors_large,21,errors,$(TARGET_LARGE))

# Read rate of the target alone, every source reading 16-beat bursts at 100
# cycles of subordinate latency, against the 16/17 of a flit-width port
.PHONY: target_read_rate
target_read_rate: check-test-target_read_rate_large
	@grep -h "^read rate:" build/tests/target_read_rate_large.log
test-target_read_rate_large:
	$(call target_sim,target_read_rate_large,12,read_rate,$(TARGET_LARGE) +per_source=96 +latency=100)

# Critical class: writes beside a stalled bulk W burst, the critical staging
# share filled and drained, critical read order through the queue, and writes
# dropped at a port reset
test-target_crit_during_bulk_w:
	$(call target_sim,target_crit_during_bulk_w,22,crit_during_bulk_w)
test-target_crit_during_bulk_w_large:
	$(call target_sim,target_crit_during_bulk_w_large,23,crit_during_bulk_w,$(TARGET_LARGE))
test-target_crit_staging:
	$(call target_sim,target_crit_staging,24,crit_staging)
test-target_crit_staging_large:
	$(call target_sim,target_crit_staging_large,25,crit_staging,$(TARGET_LARGE))
test-target_crit_read_order:
	$(call target_sim,target_crit_read_order,26,crit_read_order)
test-target_crit_read_order_large:
	$(call target_sim,target_crit_read_order_large,27,crit_read_order,$(TARGET_LARGE))
test-target_port_reset_writes:
	$(call target_sim,target_port_reset_writes,28,port_reset_writes)
test-target_port_reset_writes_large:
	$(call target_sim,target_port_reset_writes_large,29,port_reset_writes,$(TARGET_LARGE))

# A subordinate that takes each AW only after its W burst, with a port reset
test-target_w_before_aw:
	$(call target_sim,target_w_before_aw,30,w_before_aw)
test-target_w_before_aw_large:
	$(call target_sim,target_w_before_aw_large,31,w_before_aw,$(TARGET_LARGE))

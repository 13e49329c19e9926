# Local link

# $(call local_link_sim,NAME,SEED,TEST,EXTRA)
local_link_sim = $(call gx_sim,$(1),dv/local_link/local_link_tb.f,gx_local_link_tb,$(2),+test=$(3) $(4))

LOCAL_LINK_TESTS := \
  local_link_random \
  local_link_random_large \
  local_link_deadlock \
  local_link_deadlock_large

TESTS += $(LOCAL_LINK_TESTS)
.PHONY: $(addprefix test-,$(LOCAL_LINK_TESTS))

# Random packets on all four streams and all four ejected VCs, with a reset half way
test-local_link_random:
	$(call local_link_sim,local_link_random,31,random,+cycles=60000)
test-local_link_random_large:
	$(call local_link_sim,local_link_random_large,32,random,+define+GX_LARGE +cycles=40000)

# VC 1 packets stalled without credit while VC 3 responses pass (the design review, S1)
test-local_link_deadlock:
	$(call local_link_sim,local_link_deadlock,33,deadlock)
test-local_link_deadlock_large:
	$(call local_link_sim,local_link_deadlock_large,34,deadlock,+define+GX_LARGE)

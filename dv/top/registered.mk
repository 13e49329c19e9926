# Registered ports of the same-clock builds

REGISTERED_TESTS := \
  top_comb_small \
  top_comb_large \
  top_zero_exact_small \
  top_zero_exact_large \
  top_bypass_hold_small \
  top_bypass_hold_large \
  top_b2b_full_small \
  top_b2b_full_large \
  top_b_rank_small \
  top_b_rank_large \
  top_reset_held_small \
  top_reset_held_large

TESTS += $(REGISTERED_TESTS)
.PHONY: $(addprefix test-,$(REGISTERED_TESTS))

SAME_SMALL = $(TOP_SMALL) +define+GX_SAME_CLK
SAME_LARGE = $(TOP_LARGE) +define+GX_SAME_CLK

# $(call comb_sim,NAME,SEED,BUILD,ARGS)
comb_sim = $(call gx_sim,$(1),dv/top/top_comb_tb.f,gx_noc_tb,$(2),dv/top/gx_model.c $(3) \
  +define+GX_COMB_CHECK +target=$(1) $(4))

# Inputs forced to noise between clock edges under random traffic and a reset of each domain
test-top_comb_small:
	$(call comb_sim,top_comb_small,601,$(SAME_SMALL),+test=comb +txns=30 +rounds=1)
test-top_comb_large:
	$(call comb_sim,top_comb_large,602,$(SAME_LARGE),+test=comb +txns=8 +rounds=1)

# Bulk reads of 1 and 16 beats and critical reads with tokens, every pair
test-top_zero_exact_small:
	$(call top_sim,top_zero_exact_small,603,$(SAME_SMALL),+test=zero_exact)
test-top_zero_exact_large:
	$(call top_sim,top_zero_exact_large,604,$(SAME_LARGE),+test=zero_exact)

# Target READYs held low with bulk reads of four managers and a critical read waiting, a full
# return-ID table and full response staging at targets of each width
test-top_bypass_hold_small:
	$(call top_sim,top_bypass_hold_small,605,$(SAME_SMALL),+test=bypass_hold)
test-top_bypass_hold_large:
	$(call top_sim,top_bypass_hold_large,606,$(SAME_LARGE),+test=bypass_hold)

# ARs one per cycle into a full reorder buffer, then into a full ID table
test-top_b2b_full_small:
	$(call top_sim,top_b2b_full_small,607,$(SAME_SMALL),+test=b2b_full)
test-top_b2b_full_large:
	$(call top_sim,top_b2b_full_large,608,$(SAME_LARGE),+test=b2b_full)

# Bulk and critical BRESPs of different IDs waiting together behind BREADY held low
test-top_b_rank_small:
	$(call top_sim,top_b_rank_small,611,$(SAME_SMALL),+test=b_rank)
test-top_b_rank_large:
	$(call top_sim,top_b_rank_large,612,$(SAME_LARGE),+test=b_rank)

# Initiator, target and mesh resets with requests held in the port registers
test-top_reset_held_small:
	$(call top_sim,top_reset_held_small,609,$(SAME_SMALL),+test=reset_held +rounds=3)
test-top_reset_held_large:
	$(call top_sim,top_reset_held_large,610,$(SAME_LARGE),+test=reset_held +rounds=3)

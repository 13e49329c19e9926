# Directed resets with every AXI channel held against a low READY (the design review, R8)

# $(call reset_sim,NAME,SEED,DOMAIN)
reset_sim = $(call gx_sim,$(1),dv/reset/reset_tb.f,gx_reset_tb,$(2),+test=$(3))

RESET_TESTS := reset_r8_mesh reset_r8_init reset_r8_tgt

TESTS += $(RESET_TESTS)
.PHONY: $(addprefix test-,$(RESET_TESTS))

test-reset_r8_mesh:
	$(call reset_sim,reset_r8_mesh,801,mesh)
test-reset_r8_init:
	$(call reset_sim,reset_r8_init,802,initiator)
test-reset_r8_tgt:
	$(call reset_sim,reset_r8_tgt,803,target)

# Seed sweep of each domain's reset alone in mid-traffic, outside CI: make -j2 reset_sweep
RESET_SWEEP_SEEDS := $(shell seq 1001 1020)
RESET_SWEEP_LARGE_SEEDS := $(shell seq 1101 1120)
RESET_SWEEP := \
  $(foreach domain,mesh init tgt,$(addprefix sweep_reset_$(domain)_,$(RESET_SWEEP_SEEDS))) \
  $(foreach domain,mesh init tgt,$(addprefix sweep_reset_large_$(domain)_,$(RESET_SWEEP_LARGE_SEEDS))) \
  $(foreach domain,mesh init tgt,$(addprefix sweep_reset_r8_$(domain)_,$(RESET_SWEEP_SEEDS)))

.PHONY: reset_sweep
reset_sweep: $(addprefix check-test-,$(RESET_SWEEP))
	@$(call summary,$(addprefix test-,$(RESET_SWEEP)))

# One part of the sweep at a time
reset_sweep_%:
	@$(MAKE) --no-print-directory $(addprefix check-test-,$(filter sweep_reset_$*_%,$(RESET_SWEEP)))
	@$(call summary,$(addprefix test-,$(filter sweep_reset_$*_%,$(RESET_SWEEP))))

# Sweep seeds that have failed, kept in CI
RESET_SEED_TESTS := sweep_reset_tgt_1017 sweep_reset_tgt_1020 sweep_reset_large_tgt_1101
TESTS += $(RESET_SEED_TESTS)

sweep_domain = $(word $(1),$(subst _, ,$(2)))
sweep_test = $(patsubst init,reset_initiator,$(patsubst tgt,reset_target,$(patsubst mesh,reset_mesh,$(1))))
sweep_unit = $(patsubst init,initiator,$(patsubst tgt,target,$(1)))

test-sweep_reset_large_%:
	$(call top_sim,sweep_reset_large_$*,$(call sweep_domain,2,$*),$(TOP_LARGE),\
	  +test=$(call sweep_test,$(call sweep_domain,1,$*)) +txns=12 +rounds=2)
test-sweep_reset_r8_%:
	$(call reset_sim,sweep_reset_r8_$*,$(call sweep_domain,2,$*),$(call sweep_unit,$(call sweep_domain,1,$*)))
test-sweep_reset_%:
	$(call top_sim,sweep_reset_$*,$(call sweep_domain,2,$*),$(TOP_SMALL),\
	  +test=$(call sweep_test,$(call sweep_domain,1,$*)) +txns=40 +rounds=3)

# Critical class at the top: latency bound, preemption, regulator settings and latency capture

QOS_TESTS := \
  top_bound_short \
  top_preempt_large \
  top_rate_zero_large \
  top_crit_behind_bulk_large \
  top_qos_random_small \
  top_qos_random_large

TESTS += $(QOS_TESTS)
.PHONY: bound $(addprefix test-,$(QOS_TESTS))

# The full bound run, outside CI: at least 100,000 packets in the large build at the largest
# critical load that the bound admits in this traffic pattern
bound:
	GX_SIM_TIMEOUT=21600 $(call top_sim,top_bound,401,$(TOP_LARGE),+test=bound +packets=100000 +max_cycles=4000000)

# The same load cut short for CI
test-top_bound_short:
	$(call top_sim,top_bound_short,402,$(TOP_LARGE),+test=bound +packets=6000)

# A critical flit between two data flits of a bulk packet on a mesh link and an injection link
test-top_preempt_large:
	$(call top_sim,top_preempt_large,403,$(TOP_LARGE),+test=preempt +txns=24 +rounds=2)

# Rate written to zero, then depth one, while critical packets wait (the design review, R7)
test-top_rate_zero_large:
	$(call top_sim,top_rate_zero_large,404,$(TOP_LARGE),+test=rate_zero)

# Critical writes behind bulk writes held in the mesh at a full target (the design review, R2)
test-top_crit_behind_bulk_large:
	$(call top_sim,top_crit_behind_bulk_large,407,$(TOP_LARGE),+test=crit_behind_bulk +rounds=2)

# Mixed classes with random regulators, errors and backpressure, and the capture registers
test-top_qos_random_small:
	$(call top_sim,top_qos_random_small,405,$(TOP_SMALL),+test=qos_random +txns=40 +rounds=3 +zero_load_check=1)
test-top_qos_random_large:
	$(call top_sim,top_qos_random_large,406,$(TOP_LARGE),+test=qos_random +txns=12 +rounds=2 +zero_load_check=1)

# Largest regulator rate that the bound admits in the bound run's traffic pattern, outside CI
.PHONY: bound_admit
bound_admit:
	mkdir -p build/bound
	$(CC) -O2 -Wall -Idv/top -o build/bound/admit dv/top/gx_bound_admit.c dv/top/gx_bound.c -lm
	build/bound/admit

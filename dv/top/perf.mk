# Anchoring target at the top level, 17-flit packets of 16-beat writes and reads at 0.40 load

PERF_TESTS := top_perf_large

TESTS += $(PERF_TESTS)
.PHONY: $(addprefix test-,$(PERF_TESTS)) test-top_perf_large_long

test-top_perf_large:
	$(call top_sim,top_perf_large,219,$(TOP_LARGE),+test=perf +warmup=1000 +window=3000)

# The same over a longer window, outside CI
test-top_perf_large_long:
	$(call top_sim,top_perf_large_long,220,$(TOP_LARGE),+test=perf +warmup=2000 +window=20000 +max_cycles=2000000)

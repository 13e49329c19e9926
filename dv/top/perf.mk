# Anchoring target at the top level, 17-flit packets of 16-beat writes and reads at 0.40 load,
# and the accepted load through the network interfaces past saturation

PERF_TESTS := top_perf_large top_throughput_small top_throughput_large

TESTS += $(PERF_TESTS)
.PHONY: $(addprefix test-,$(PERF_TESTS)) test-top_perf_large_long throughput

test-top_perf_large:
	$(call top_sim,top_perf_large,219,$(TOP_LARGE),+test=perf +warmup=1000 +window=3000)

# The same over a longer window, outside CI
test-top_perf_large_long:
	$(call top_sim,top_perf_large_long,220,$(TOP_LARGE),+test=perf +warmup=2000 +window=20000 +max_cycles=2000000)

# Uniform-random AXI reads and writes, every source offering a full flit per cycle
test-top_throughput_small:
	$(call top_sim,top_throughput_small,221,$(TOP_SMALL),+test=throughput +load=1000)

test-top_throughput_large:
	$(call top_sim,top_throughput_large,222,$(TOP_LARGE),+test=throughput +load=1000)

# Offered load swept past saturation in both builds, outside CI
THROUGHPUT_LOADS := 200 300 400 500 600 800 1000
THROUGHPUT_RUNS := $(foreach build,small large,$(addprefix throughput_$(build)_,$(THROUGHPUT_LOADS)))

throughput: $(addprefix check-test-,$(THROUGHPUT_RUNS))
	@$(call summary,$(addprefix test-,$(THROUGHPUT_RUNS)))
	@grep -h "refused at the sources" $(patsubst %,build/tests/%.log,$(THROUGHPUT_RUNS))

test-throughput_small_%:
	$(call top_sim,throughput_small_$*,223,$(TOP_SMALL),+test=throughput +load=$* +window=4000)

test-throughput_large_%:
	$(call top_sim,throughput_large_$*,224,$(TOP_LARGE),+test=throughput +load=$* +window=4000)

# The saturation figure over several seeds and a longer window in both builds, outside CI. Two
# runs at a time, because a large-build run takes about 3 GB.
THROUGHPUT_TARGET := 0.40
THROUGHPUT_SEEDS := $(shell seq 6101 6116)
THROUGHPUT_SEED_ARGS := +test=throughput +load=1000 +warmup=1000 +window=8000
THROUGHPUT_SEED_RUNS := $(foreach build,small large,$(addprefix throughput_seed_$(build)_,$(THROUGHPUT_SEEDS)))

.PHONY: throughput_seeds
throughput_seeds:
	@$(MAKE) --no-print-directory -j2 $(addprefix check-test-,$(THROUGHPUT_SEED_RUNS))
	@dv/top/throughput_seeds.sh $(THROUGHPUT_TARGET) $(THROUGHPUT_SEED_RUNS)

test-throughput_seed_small_%:
	GX_SIM_TIMEOUT=3600 $(call top_sim,throughput_seed_small_$*,$*,$(TOP_SMALL),$(THROUGHPUT_SEED_ARGS))

test-throughput_seed_large_%:
	GX_SIM_TIMEOUT=3600 $(call top_sim,throughput_seed_large_$*,$*,$(TOP_LARGE),$(THROUGHPUT_SEED_ARGS))

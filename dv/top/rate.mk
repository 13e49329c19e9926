# Read rate of one DDR-port target, 16-beat reads at 100 cycles of subordinate latency

RATE_TESTS := top_read_rate_large

TESTS += $(RATE_TESTS)
.PHONY: $(addprefix test-,$(RATE_TESTS)) read_rate

# Four readers keep the response stream of the target busy, checked against the 16/20 floor
test-top_read_rate_large:
	$(call top_sim,top_read_rate_large,409,$(TOP_LARGE) +define+GX_SAME_CLK,+test=read_rate +readers=4 +txns=24 +check_rate=1)

# One, two and four readers, outside CI
READ_RATE_READERS := 1 2 4
read_rate: $(addprefix check-test-read_rate_large_,$(READ_RATE_READERS))
	@$(call summary,$(addprefix test-read_rate_large_,$(READ_RATE_READERS)))
	@grep -h "^read rate: [0-9]" $(patsubst %,build/tests/read_rate_large_%.log,$(READ_RATE_READERS))
test-read_rate_large_%:
	$(call top_sim,read_rate_large_$*,410,$(TOP_LARGE) +define+GX_SAME_CLK,+test=read_rate +readers=$* +txns=96 +latency=100)

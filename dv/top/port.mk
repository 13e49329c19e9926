# Port tests: narrow wrapping bursts, port clocks, saturation, review cases S3 and R11

PORT_TESTS := \
  top_narrow_wrap_small \
  top_narrow_wrap_large \
  top_clock_spread_small \
  top_clock_spread_large \
  top_s3_mesh_reset \
  top_reset_mesh_large \
  top_reset_init_large \
  top_reset_tgt_s1005 \
  top_reset_tgt_s1006

TESTS += $(PORT_TESTS)
.PHONY: $(addprefix test-,$(PORT_TESTS)) saturation read_latency clock_sweep

# 64 and 128-bit WRAP bursts of 2 to 16 beats at every start offset, then mixed into random traffic
test-top_narrow_wrap_small:
	$(call top_sim,top_narrow_wrap_small,401,$(TOP_SMALL),+test=narrow_wrap +txns=40)
test-top_narrow_wrap_large:
	$(call top_sim,top_narrow_wrap_large,402,$(TOP_LARGE),+test=narrow_wrap +txns=12)

# Random traffic with every asynchronous port clock from half to twice the mesh clock
test-top_clock_spread_small:
	$(call top_sim,top_clock_spread_small,403,$(TOP_SMALL),+test=clock_spread +clock_spread +txns=60)
test-top_clock_spread_large:
	$(call top_sim,top_clock_spread_large,404,$(TOP_LARGE),+test=clock_spread +clock_spread +txns=16)

# W driven ahead of AW at the initiators across mesh resets (the design review, S3)
test-top_s3_mesh_reset:
	$(call top_sim,top_s3_mesh_reset,405,$(TOP_SMALL),+test=s3_mesh_reset +txns=24 +rounds=4)

# Seeds of the reset sweep kept in CI
test-top_reset_mesh_large:
	$(call top_sim,top_reset_mesh_large,1101,$(TOP_LARGE),+test=reset_mesh +txns=12 +rounds=2)
test-top_reset_init_large:
	$(call top_sim,top_reset_init_large,1101,$(TOP_LARGE),+test=reset_initiator +txns=12 +rounds=2)
test-top_reset_tgt_s1005:
	$(call top_sim,top_reset_tgt_s1005,1005,$(TOP_SMALL),+test=reset_target +txns=40 +rounds=3)
test-top_reset_tgt_s1006:
	$(call top_sim,top_reset_tgt_s1006,1006,$(TOP_SMALL),+test=reset_target +txns=40 +rounds=3)

# Figures outside CI: flits per packet and bandwidth at saturation, and the R11 read run
SATURATION := saturation_small saturation_large
saturation: $(addprefix check-test-,$(SATURATION))
	@$(call summary,$(addprefix test-,$(SATURATION)))
	@grep -h "^saturation:" $(patsubst %,build/tests/%.log,$(SATURATION))
test-saturation_small:
	$(call top_sim,saturation_small,406,$(TOP_SMALL) +define+GX_SAME_CLK,+test=saturation)
test-saturation_large:
	$(call top_sim,saturation_large,407,$(TOP_LARGE),+test=saturation)

READ_LATENCIES := 100 25 50 75 125
read_latency: $(addprefix check-test-read_latency_large_,$(READ_LATENCIES))
	@$(call summary,$(addprefix test-read_latency_large_,$(READ_LATENCIES)))
	@grep -h "^read latency:" $(patsubst %,build/tests/read_latency_large_%.log,$(READ_LATENCIES))
test-read_latency_large_%:
	$(call top_sim,read_latency_large_$*,408,$(TOP_LARGE) +define+GX_SAME_CLK,+test=read_latency +txns=24 +latency=$*)

# Clock spread sweep outside CI: random seeds, then every asynchronous port at one ratio
CLOCK_SWEEP_SEEDS := $(shell seq 421 430)
CLOCK_SWEEP_PERIODS := 2600 2167 1857 1625 1444 1300
CLOCK_SWEEP := $(addprefix clock_small_,$(CLOCK_SWEEP_SEEDS)) \
  $(addprefix clock_large_,$(wordlist 1,4,$(CLOCK_SWEEP_SEEDS))) \
  $(addprefix clock_period_small_,$(CLOCK_SWEEP_PERIODS)) \
  $(addprefix clock_period_large_,$(CLOCK_SWEEP_PERIODS))
clock_sweep: $(addprefix check-test-,$(CLOCK_SWEEP))
	@$(call summary,$(addprefix test-,$(CLOCK_SWEEP)))
	@grep -h "^clock spread: target" $(patsubst %,build/tests/%.log,$(CLOCK_SWEEP)) | sort | uniq -c | sort -rn | head -40
test-clock_small_%:
	$(call top_sim,clock_small_$*,$*,$(TOP_SMALL),+test=clock_spread +clock_spread +txns=60)
test-clock_large_%:
	$(call top_sim,clock_large_$*,$*,$(TOP_LARGE),+test=clock_spread +clock_spread +txns=16)
test-clock_period_small_%:
	$(call top_sim,clock_period_small_$*,431,$(TOP_SMALL),+test=clock_spread +clock_spread +port_period=$* +txns=60)
test-clock_period_large_%:
	$(call top_sim,clock_period_large_$*,432,$(TOP_LARGE),+test=clock_spread +clock_spread +port_period=$* +txns=16)

# Port tests: narrow wrapping bursts, port clocks, saturation, review cases S3 and R11

PORT_TESTS := \
  top_narrow_wrap_small \
  top_narrow_wrap_large \
  top_clock_spread_small \
  top_clock_spread_large \
  top_s3_mesh_reset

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

# Directed cases at the ports: stray responses, QoS writes while requests wait, reads held at a
# narrow port

DIRECTED_TESTS := \
  top_stray_one_small \
  top_stray_one_large \
  top_stray_all_small \
  top_stray_all_large \
  top_stray_flood_small \
  top_stray_flood_large \
  top_qos_wait_reads_small \
  top_qos_wait_reads_large \
  top_qos_wait_writes_small \
  top_qos_wait_writes_large \
  top_qos_wait_reads_rate_small \
  top_qos_wait_reads_rate_large \
  top_qos_wait_writes_rate_small \
  top_qos_wait_writes_rate_large \
  top_narrow_hold_n1_large \
  top_narrow_hold_n12_large

TESTS += $(DIRECTED_TESTS)
.PHONY: $(addprefix test-,$(DIRECTED_TESTS))

# An R with RLAST and a B of unused IDs in two consecutive port cycles, at each target alone, then
# at every target at once, then in every cycle for a stretch; ERR_COUNT_PROTO read exactly
test-top_stray_one_small:
	$(call top_sim,top_stray_one_small,501,$(TOP_SMALL),+test=stray +stray=one)
test-top_stray_one_large:
	$(call top_sim,top_stray_one_large,502,$(TOP_LARGE),+test=stray +stray=one)
test-top_stray_all_small:
	$(call top_sim,top_stray_all_small,503,$(TOP_SMALL),+test=stray +stray=all)
test-top_stray_all_large:
	$(call top_sim,top_stray_all_large,504,$(TOP_LARGE),+test=stray +stray=all)
test-top_stray_flood_small:
	$(call top_sim,top_stray_flood_small,505,$(TOP_SMALL),+test=stray +stray=flood +stray_cycles=2000)
test-top_stray_flood_large:
	$(call top_sim,top_stray_flood_large,506,$(TOP_LARGE),+test=stray +stray=flood +stray_cycles=1000)

# Bulk reads held by RREADY or writes without W beats wait at a mesh-clock initiator, then
# QOS_THRESH is written, or QOS_REG RATE is written to zero and back
test-top_qos_wait_reads_small:
	$(call top_sim,top_qos_wait_reads_small,511,$(TOP_SMALL),+test=qos_waiting +change=thresh)
test-top_qos_wait_reads_large:
	$(call top_sim,top_qos_wait_reads_large,512,$(TOP_LARGE),+test=qos_waiting +change=thresh)
test-top_qos_wait_writes_small:
	$(call top_sim,top_qos_wait_writes_small,513,$(TOP_SMALL),+test=qos_waiting +change=thresh +waiting_writes)
test-top_qos_wait_writes_large:
	$(call top_sim,top_qos_wait_writes_large,514,$(TOP_LARGE),+test=qos_waiting +change=thresh +waiting_writes)
test-top_qos_wait_reads_rate_small:
	$(call top_sim,top_qos_wait_reads_rate_small,515,$(TOP_SMALL),+test=qos_waiting +change=rate)
test-top_qos_wait_reads_rate_large:
	$(call top_sim,top_qos_wait_reads_rate_large,516,$(TOP_LARGE),+test=qos_waiting +change=rate)
test-top_qos_wait_writes_rate_small:
	$(call top_sim,top_qos_wait_writes_rate_small,517,$(TOP_SMALL),+test=qos_waiting +change=rate +waiting_writes)
test-top_qos_wait_writes_rate_large:
	$(call top_sim,top_qos_wait_writes_rate_large,518,$(TOP_LARGE),+test=qos_waiting +change=rate +waiting_writes)

# 84 single-beat reads to random targets back to back with RREADY low at the 128-bit and the
# 64-bit mesh-clock initiators
test-top_narrow_hold_n1_large:
	$(call top_sim,top_narrow_hold_n1_large,521,$(TOP_LARGE),+test=narrow_hold +source=1)
test-top_narrow_hold_n12_large:
	$(call top_sim,top_narrow_hold_n12_large,522,$(TOP_LARGE),+test=narrow_hold +source=12)

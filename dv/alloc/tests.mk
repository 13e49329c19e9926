# Allocator against its reference model

# $(call alloc_sim,NAME,SEED,MODE,ANCHOR,CYCLES,EXTRA)
alloc_sim = $(call gx_sim,$(1),dv/alloc/alloc_tb.f,gx_alloc_tb,$(2),+mode=$(3) +anchor=$(4) +cycles=$(5) $(6))

ALLOC_TESTS := \
  alloc_noanchor \
  alloc_noanchor_uniform \
  alloc_noanchor_contention \
  alloc_noanchor_critical \
  alloc_anchor \
  alloc_anchor_uniform \
  alloc_anchor_contention \
  alloc_anchor_critical \
  alloc_reset

TESTS += $(ALLOC_TESTS)
.PHONY: $(addprefix test-,$(ALLOC_TESTS))

# Anchoring off, with random downstream anchor requests that must change nothing
test-alloc_noanchor:
	$(call alloc_sim,alloc_noanchor,1,mixed,0,100000)
test-alloc_noanchor_uniform:
	$(call alloc_sim,alloc_noanchor_uniform,2,uniform,0,50000)
test-alloc_noanchor_contention:
	$(call alloc_sim,alloc_noanchor_contention,3,contention,0,50000)
test-alloc_noanchor_critical:
	$(call alloc_sim,alloc_noanchor_critical,4,critical,0,50000)

# Anchoring switched per port, with downstream requests that follow each packet
test-alloc_anchor:
	$(call alloc_sim,alloc_anchor,5,mixed,1,100000)
test-alloc_anchor_uniform:
	$(call alloc_sim,alloc_anchor_uniform,6,uniform,1,50000)
test-alloc_anchor_contention:
	$(call alloc_sim,alloc_anchor_contention,7,contention,1,50000)
test-alloc_anchor_critical:
	$(call alloc_sim,alloc_anchor_critical,8,critical,1,50000)

# Frequent resets, so that the arbiters' reset values meet several requesters
test-alloc_reset:
	$(call alloc_sim,alloc_reset,9,mixed,1,40000,+resets=40)

# Anchoring tests of the router mesh, each router checked against its reference

# $(call anchor_sim,NAME,SEED,EXTRA)
anchor_sim = $(call gx_sim,$(1),dv/anchor/anchor_tb.f,gx_anchor_tb,$(2),+target=$(1) +define+GX_LARGE $(3))

ANCHOR_TESTS := \
  anchor_target_on \
  anchor_target_off \
  anchor_chain \
  anchor_tail_race \
  anchor_opposite \
  anchor_eject_stall \
  anchor_toggle \
  anchor_reset \
  anchor_random \
  anchor_random_bulk \
  anchor_class_pointer \
  anchor_anc1 \
  anchor_anc2 \
  anchor_anc3 \
  anchor_anc4 \
  anchor_anc5 \
  anchor_anc6 \
  anchor_anc7

TESTS += $(ANCHOR_TESTS)
.PHONY: $(addprefix test-,$(ANCHOR_TESTS))

# 17-flit bulk packets at 0.40 flits per node per cycle, the second run only reports
test-anchor_target_on:
	$(call anchor_sim,anchor_target_on,201,+test=target +anchor=1)
test-anchor_target_off:
	$(call anchor_sim,anchor_target_off,202,+test=target +anchor=0)

# Directed cases on rows and columns of the large mesh
test-anchor_chain:
	$(call anchor_sim,anchor_chain,203,+test=chain)
test-anchor_tail_race:
	$(call anchor_sim,anchor_tail_race,204,+test=tail_race)
test-anchor_opposite:
	$(call anchor_sim,anchor_opposite,205,+test=opposite)
test-anchor_eject_stall:
	$(call anchor_sim,anchor_eject_stall,206,+test=eject_stall)
test-anchor_toggle:
	$(call anchor_sim,anchor_toggle,207,+test=toggle)
test-anchor_reset:
	$(call anchor_sim,anchor_reset,208,+test=reset)

# Random traffic with ejection backpressure, timeouts and enables switched
test-anchor_random:
	$(call anchor_sim,anchor_random,209,+test=random +backpressure=1 +toggle=300 +packets=150)
test-anchor_random_bulk:
	$(call anchor_sim,anchor_random_bulk,210,+test=random +bulk_only +backpressure=1 +toggle=300 +packets=150)

# Both bulk VCs of one input move while critical flits take every other cycle
test-anchor_class_pointer:
	$(call anchor_sim,anchor_class_pointer,211,+test=class_pointer)

# Cases of the anchor protocol model, numbered as in the anchor test cases
$(foreach number,1 2 3 4 5 6 7,$(eval test-anchor_anc$(number): ; \
  $$(call anchor_sim,anchor_anc$(number),$(number)20,+test=model_case +case=$(number))))

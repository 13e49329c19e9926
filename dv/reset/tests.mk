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

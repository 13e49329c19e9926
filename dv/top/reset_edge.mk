# Resets falling just before a rising edge of clk at the mesh-clock ports, with the port edge check
# armed at every port that stays out of reset

RESET_EDGE_CASES := init_ar init_aw tgt_w tgt_ar init_port tgt_port
RESET_EDGE_TESTS := $(foreach case,$(RESET_EDGE_CASES),top_reset_edge_$(case)_small top_reset_edge_$(case)_large) \
  top_reset_edge_tgt_port_large_b

TESTS += $(RESET_EDGE_TESTS)
.PHONY: $(addprefix test-,$(RESET_EDGE_TESTS))

# $(call reset_edge_sim,CASE,SUFFIX,SEED,DEFINE,TXNS), the suffix naming the log and the target
reset_edge_sim = $(call gx_sim,top_reset_edge_$(1)_$(2),dv/top/top_edge_tb.f,gx_noc_tb,$(3),\
  dv/top/gx_model.c $(4) +target=top_reset_edge_$(1)_$(2) +test=reset_edge +edge_case=$(1) +txns=$(5))

# (a) The mesh reset in the cycle of an AR or an AW handshake at each mesh-clock initiator
test-top_reset_edge_init_ar_small:
	$(call reset_edge_sim,init_ar,small,1201,$(TOP_SMALL),16)
test-top_reset_edge_init_ar_large:
	$(call reset_edge_sim,init_ar,large,1202,$(TOP_LARGE),6)
test-top_reset_edge_init_aw_small:
	$(call reset_edge_sim,init_aw,small,1203,$(TOP_SMALL),16)
test-top_reset_edge_init_aw_large:
	$(call reset_edge_sim,init_aw,large,1204,$(TOP_LARGE),6)

# (b) The mesh reset in a W burst with WREADY high, and in the first cycle of an AR, at each
# mesh-clock target
test-top_reset_edge_tgt_w_small:
	$(call reset_edge_sim,tgt_w,small,1205,$(TOP_SMALL),16)
test-top_reset_edge_tgt_w_large:
	$(call reset_edge_sim,tgt_w,large,1206,$(TOP_LARGE),6)
test-top_reset_edge_tgt_ar_small:
	$(call reset_edge_sim,tgt_ar,small,1207,$(TOP_SMALL),16)
test-top_reset_edge_tgt_ar_large:
	$(call reset_edge_sim,tgt_ar,large,1208,$(TOP_LARGE),6)

# (c) A port reset at each mesh-clock initiator with B and R waiting under BREADY and RREADY low,
# and at each mesh-clock target with AR, W, R and B at the port
test-top_reset_edge_init_port_small:
	$(call reset_edge_sim,init_port,small,1209,$(TOP_SMALL),16)
test-top_reset_edge_init_port_large:
	$(call reset_edge_sim,init_port,large,1210,$(TOP_LARGE),6)
test-top_reset_edge_tgt_port_small:
	$(call reset_edge_sim,tgt_port,small,1211,$(TOP_SMALL),16)
# The large target case takes every other mesh-clock target in each of two tests
test-top_reset_edge_tgt_port_large:
	$(call reset_edge_sim,tgt_port,large,1212,$(TOP_LARGE),6 +edge_parts=2 +edge_part=0)
test-top_reset_edge_tgt_port_large_b:
	$(call reset_edge_sim,tgt_port,large_b,1213,$(TOP_LARGE),6 +edge_parts=2 +edge_part=1)

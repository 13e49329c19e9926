# Port resets falling in the time step of a rising edge of the port clock, with a handshake at
# that edge, at every port of a kind

RESET_CUT_CASES := init_ar init_aw init_w_mid init_w_last tgt_r_first tgt_r_mid tgt_r_last tgt_b \
  async_r async_b
RESET_CUT_TESTS := $(foreach case,$(RESET_CUT_CASES),\
  top_reset_cut_$(case)_small top_reset_cut_$(case)_large top_reset_cut_$(case)_large_b)

TESTS += $(RESET_CUT_TESTS)
.PHONY: $(addprefix test-,$(RESET_CUT_TESTS))

# $(call reset_cut_sim,CASE,SUFFIX,SEED,DEFINE,EXTRA)
reset_cut_sim = $(call gx_sim,top_reset_cut_$(1)_$(2),dv/top/top_edge_tb.f,gx_noc_tb,$(3),\
  dv/top/gx_model.c $(4) +target=top_reset_cut_$(1)_$(2) +test=reset_cut +cut_case=$(1) $(5))

# The small build takes every port of a case in one test. The large build takes every other port
# in each of two, so that each stays well under five minutes.

# An AR, an AW, a W beat inside a burst and a last W beat at each mesh-clock initiator
test-top_reset_cut_init_ar_small:
	$(call reset_cut_sim,init_ar,small,1301,$(TOP_SMALL),+txns=16)
test-top_reset_cut_init_ar_large:
	$(call reset_cut_sim,init_ar,large,1302,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_init_ar_large_b:
	$(call reset_cut_sim,init_ar,large_b,1303,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)
test-top_reset_cut_init_aw_small:
	$(call reset_cut_sim,init_aw,small,1304,$(TOP_SMALL),+txns=16)
test-top_reset_cut_init_aw_large:
	$(call reset_cut_sim,init_aw,large,1305,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_init_aw_large_b:
	$(call reset_cut_sim,init_aw,large_b,1306,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)
test-top_reset_cut_init_w_mid_small:
	$(call reset_cut_sim,init_w_mid,small,1307,$(TOP_SMALL),+txns=16)
test-top_reset_cut_init_w_mid_large:
	$(call reset_cut_sim,init_w_mid,large,1308,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_init_w_mid_large_b:
	$(call reset_cut_sim,init_w_mid,large_b,1309,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)
test-top_reset_cut_init_w_last_small:
	$(call reset_cut_sim,init_w_last,small,1310,$(TOP_SMALL),+txns=16)
test-top_reset_cut_init_w_last_large:
	$(call reset_cut_sim,init_w_last,large,1311,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_init_w_last_large_b:
	$(call reset_cut_sim,init_w_last,large_b,1312,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)

# The first, a middle and the last R beat of a burst, and a B, at each mesh-clock target
test-top_reset_cut_tgt_r_first_small:
	$(call reset_cut_sim,tgt_r_first,small,1313,$(TOP_SMALL),+txns=16)
test-top_reset_cut_tgt_r_first_large:
	$(call reset_cut_sim,tgt_r_first,large,1314,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_tgt_r_first_large_b:
	$(call reset_cut_sim,tgt_r_first,large_b,1315,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)
test-top_reset_cut_tgt_r_mid_small:
	$(call reset_cut_sim,tgt_r_mid,small,1316,$(TOP_SMALL),+txns=16)
test-top_reset_cut_tgt_r_mid_large:
	$(call reset_cut_sim,tgt_r_mid,large,1317,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_tgt_r_mid_large_b:
	$(call reset_cut_sim,tgt_r_mid,large_b,1318,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)
test-top_reset_cut_tgt_r_last_small:
	$(call reset_cut_sim,tgt_r_last,small,1319,$(TOP_SMALL),+txns=16)
test-top_reset_cut_tgt_r_last_large:
	$(call reset_cut_sim,tgt_r_last,large,1320,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_tgt_r_last_large_b:
	$(call reset_cut_sim,tgt_r_last,large_b,1321,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)
test-top_reset_cut_tgt_b_small:
	$(call reset_cut_sim,tgt_b,small,1322,$(TOP_SMALL),+txns=16)
test-top_reset_cut_tgt_b_large:
	$(call reset_cut_sim,tgt_b,large,1323,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_tgt_b_large_b:
	$(call reset_cut_sim,tgt_b,large_b,1324,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)

# An R beat (first, middle and last in turn) and a B at each asynchronous target, at its own clock
test-top_reset_cut_async_r_small:
	$(call reset_cut_sim,async_r,small,1325,$(TOP_SMALL),+txns=16)
test-top_reset_cut_async_r_large:
	$(call reset_cut_sim,async_r,large,1326,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_async_r_large_b:
	$(call reset_cut_sim,async_r,large_b,1327,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)
test-top_reset_cut_async_b_small:
	$(call reset_cut_sim,async_b,small,1328,$(TOP_SMALL),+txns=16)
test-top_reset_cut_async_b_large:
	$(call reset_cut_sim,async_b,large,1329,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=0)
test-top_reset_cut_async_b_large_b:
	$(call reset_cut_sim,async_b,large_b,1330,$(TOP_LARGE),+txns=6 +cut_parts=2 +cut_part=1)

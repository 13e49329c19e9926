# Top-level tests of gx_noc against the reference model

# $(call top_sim,NAME,SEED,BUILD,ARGS)
top_sim = $(call gx_sim,$(1),dv/top/top_tb.f,gx_noc_tb,$(2),dv/top/gx_model.c $(3) +target=$(1) $(4))

# The same in four states, X at every register start
top_sim_x = $(call gx_sim_x,$(1),dv/top/top_tb.f,gx_noc_tb,$(2),dv/top/gx_model.c $(3) +target=$(1) $(4))

TOP_SMALL := +define+GX_SMALL
TOP_LARGE := +define+GX_LARGE

TOP_TESTS := \
  top_small_random \
  top_large_random \
  top_split_writes_small \
  top_split_writes_large \
  top_split_writes_crit_small \
  top_qos_pass_small \
  top_same_id_small \
  top_same_id_large \
  top_errors_small \
  top_errors_large \
  top_rob_fill_small \
  top_rob_fill_large \
  top_zero_load_small \
  top_zero_load_large \
  top_reset_mesh \
  top_reset_init \
  top_reset_tgt \
  top_reset_init_s302 \
  top_reset_tgt_s301 \
  top_reset_tgt_s304 \
  top_reset_tgt_b_s1041 \
  top_reset_tgt_b_fixed_s2004 \
  top_settings_small \
  top_settings_large \
  top_four_state_small \
  top_four_state_large \
  top_full_tables_small \
  top_full_tables_large \
  top_accept_small \
  top_accept_large

TESTS += $(TOP_TESTS)
.PHONY: $(addprefix test-,$(TOP_TESTS))

# Random traffic with backpressure, subordinate errors and two address maps
test-top_small_random:
	$(call top_sim,top_small_random,201,$(TOP_SMALL),+test=random +txns=60)
test-top_large_random:
	$(call top_sim,top_large_random,202,$(TOP_LARGE),+test=random_fill +txns=60 +max_out=32 +long_pct=60 +id_pool=24 +min_fills=2)

# Every node writes multi-piece bursts to one slow target (the design review, R1)
test-top_split_writes_small:
	$(call top_sim,top_split_writes_small,203,$(TOP_SMALL),+test=split_writes)
test-top_split_writes_large:
	$(call top_sim,top_split_writes_large,204,$(TOP_LARGE),+test=split_writes +rounds=1 +ids=2)
test-top_split_writes_crit_small:
	$(call top_sim,top_split_writes_crit_small,205,$(TOP_SMALL),+test=split_writes +crit=1)

# Bulk requests passing a critical one that waits for tokens, and the class lock
test-top_qos_pass_small:
	$(call top_sim,top_qos_pass_small,219,$(TOP_SMALL),+test=qos_pass)

# Same-ID writes then a read of one address, subordinates reordering IDs (R3)
test-top_same_id_small:
	$(call top_sim,top_same_id_small,206,$(TOP_SMALL),+test=same_id +rounds=6)
test-top_same_id_large:
	$(call top_sim,top_same_id_large,207,$(TOP_LARGE),+test=same_id +rounds=2)

# Random byte strobes, per-beat error responses and the error log (R4)
test-top_errors_small:
	$(call top_sim,top_errors_small,208,$(TOP_SMALL),+test=errors +txns=40)
test-top_errors_large:
	$(call top_sim,top_errors_large,209,$(TOP_LARGE),+test=errors +txns=8 +rounds=1)

# Reorder buffer nearly full, then a long or wrapping burst (R6)
test-top_rob_fill_small:
	$(call top_sim,top_rob_fill_small,210,$(TOP_SMALL),+test=rob_fill +rounds=4)
test-top_rob_fill_large:
	$(call top_sim,top_rob_fill_large,211,$(TOP_LARGE),+test=rob_fill +rounds=1)

# Zero-load AR latency of a bulk and a critical read over every pair of the same-clock builds (R9)
test-top_zero_load_small:
	$(call top_sim,top_zero_load_small,212,$(TOP_SMALL) +define+GX_SAME_CLK,+test=zero_load)
test-top_zero_load_large:
	$(call top_sim,top_zero_load_large,213,$(TOP_LARGE) +define+GX_SAME_CLK,+test=zero_load)

# Reset of one domain in mid-traffic, then an access right after the release (R8)
test-top_reset_mesh:
	$(call top_sim,top_reset_mesh,214,$(TOP_SMALL),+test=reset_mesh +txns=40 +rounds=2)
test-top_reset_init:
	$(call top_sim,top_reset_init,215,$(TOP_SMALL),+test=reset_initiator +txns=40 +rounds=3)
test-top_reset_tgt:
	$(call top_sim,top_reset_tgt,216,$(TOP_SMALL),+test=reset_target +txns=40 +rounds=3)

test-top_reset_init_s302:
	$(call top_sim,top_reset_init_s302,302,$(TOP_SMALL),+test=reset_initiator +txns=40 +rounds=3)
test-top_reset_tgt_s301:
	$(call top_sim,top_reset_tgt_s301,301,$(TOP_SMALL),+test=reset_target +txns=40 +rounds=3)
test-top_reset_tgt_s304:
	$(call top_sim,top_reset_tgt_s304,304,$(TOP_SMALL),+test=reset_target +txns=40 +rounds=3)

# A reset of the 64-bit asynchronous target inside the port cycle of a B handshake, then
# pieces of FIXED bursts with the same AR or AW on both sides of the reset, the second test
# with more FIXED bursts and sparse strobes
test-top_reset_tgt_b_s1041:
	$(call top_sim,top_reset_tgt_b_s1041,1041,$(TOP_SMALL),+test=reset_target +txns=40 +rounds=3 \
	  +reset_on_b +reset_node=3)
test-top_reset_tgt_b_fixed_s2004:
	$(call top_sim,top_reset_tgt_b_fixed_s2004,2004,$(TOP_SMALL),+test=reset_target +txns=40 +rounds=3 \
	  +reset_on_b +reset_node=3 +fixed_pct=60 +strobe_sparse_pct=50)

# Anchoring writes at the mesh ports in mid-traffic, then region rewrites with probes
test-top_settings_small:
	$(call top_sim,top_settings_small,217,$(TOP_SMALL),+test=settings +txns=40 +rounds=2)
test-top_settings_large:
	$(call top_sim,top_settings_large,218,$(TOP_LARGE),+test=settings +txns=12 +rounds=1)

# Four-state start: no X at the ports or in the design after reset, then random traffic
test-top_four_state_small:
	$(call top_sim_x,top_four_state_small,220,$(TOP_SMALL),+test=four_state +txns=24)
test-top_four_state_large:
	$(call top_sim_x,top_four_state_large,221,$(TOP_LARGE),+test=four_state +txns=10)

# Initiator ID tables and target return-ID tables filled, held full under traffic, and drained
test-top_full_tables_small:
	$(call top_sim,top_full_tables_small,222,$(TOP_SMALL),+test=full_tables +rounds=2)
test-top_full_tables_large:
	$(call top_sim,top_full_tables_large,223,$(TOP_LARGE),+test=full_tables +rounds=1)

# Back-to-back ARs and AWs at every idle port of the same-clock builds
test-top_accept_small:
	$(call top_sim,top_accept_small,224,$(TOP_SMALL) +define+GX_SAME_CLK,+test=accept)
test-top_accept_large:
	$(call top_sim,top_accept_large,225,$(TOP_LARGE) +define+GX_SAME_CLK,+test=accept)

# Seeds of the seed sweep that have failed (make seed_sweep)
SEED_TESTS := \
  top_qos_random_small_s412 \
  top_qos_random_small_s414 \
  top_qos_random_small_s5001 \
  top_qos_random_small_s5025 \
  top_qos_random_small_s5026 \
  top_qos_random_large_s6004 \
  top_reset_init_small_s5003 \
  top_reset_tgt_small_s5003 \
  top_reset_tgt_small_s5009

TESTS += $(SEED_TESTS)
.PHONY: $(addprefix test-,$(SEED_TESTS))

# Mixed QoS seeds that hang with a split critical read and a split bulk read at one port, run
# with the sweep's own plusargs
test-top_qos_random_small_s412:
	$(call top_sim,top_qos_random_small_s412,412,$(TOP_SMALL),$(SEED_ARGS_qos_random_small))
test-top_qos_random_small_s414:
	$(call top_sim,top_qos_random_small_s414,414,$(TOP_SMALL),$(SEED_ARGS_qos_random_small))
test-top_qos_random_small_s5001:
	$(call top_sim,top_qos_random_small_s5001,5001,$(TOP_SMALL),$(SEED_ARGS_qos_random_small))
test-top_qos_random_small_s5025:
	$(call top_sim,top_qos_random_small_s5025,5025,$(TOP_SMALL),$(SEED_ARGS_qos_random_small))
test-top_qos_random_small_s5026:
	$(call top_sim,top_qos_random_small_s5026,5026,$(TOP_SMALL),$(SEED_ARGS_qos_random_small))

# A clear of LAT_BULK keeps a tail ejected the cycle before its first access cycle
test-top_qos_random_large_s6004:
	$(call top_sim,top_qos_random_large_s6004,6004,$(TOP_LARGE),$(SEED_ARGS_qos_random_large))

# A narrow WRAP to an unmapped page is the first logged error, and the log holds its packed address
test-top_reset_init_small_s5003:
	$(call top_sim,top_reset_init_small_s5003,5003,$(TOP_SMALL),+test=reset_initiator +txns=12 +rounds=2)
test-top_reset_tgt_small_s5003:
	$(call top_sim,top_reset_tgt_small_s5003,5003,$(TOP_SMALL),+test=reset_target +txns=12 +rounds=2)

# A target reset answers some pieces of a FIXED read that share one AR and presents a later one
test-top_reset_tgt_small_s5009:
	$(call top_sim,top_reset_tgt_small_s5009,5009,$(TOP_SMALL),$(SEED_ARGS_reset_tgt_small))

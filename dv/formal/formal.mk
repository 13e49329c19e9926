# Mesh proofs, one SymbiYosys run per .sby file in dv/formal

# Proofs that CI runs, the longest first so that make -j does not start one of
# them last
FORMAL_PROOFS := \
  release_2x2 \
  progress_anchor_short_2x1 \
  progress_2x1 \
  safety_2x2 \
  progress_rr_short_2x1 \
  safety_stage_2x1 \
  safety_2x1 \
  release_2x1 \
  corollary_2x1 \
  opposite_bmc_2x1 \
  opposite_moves_2x1 \
  opposite_witness_2x2 \
  opposite_idle_2x1 \
  opposite_witness_2x1 \
  anchor_wait_2x1 \
  corollary_cover_2x1 \
  cut_load_buf \
  cut_tgt_stage

# Proofs that fail or stay undecided on the current router, and the 2x2 corollary runs, which pass
# but are kept out of CI for their run time, run by 'make formal_open'
FORMAL_OPEN := \
  progress_rr_2x1 \
  progress_anchor_2x1 \
  progress_2x2 \
  progress_rr_2x2 \
  progress_anchor_2x2 \
  opposite_2x1 \
  opposite_2x2 \
  opposite_pdr_2x1 \
  opposite_split_2x1 \
  opposite_rank_2x1 \
  opposite_rank_pdr_2x1 \
  opposite_idle_2x2 \
  corollary_2x2 \
  corollary_cover_2x2

# Proofs of handshakes cut by a port reset, which have a rule of their own
CUT_PROOFS := cut_load_buf cut_tgt_stage

FORMAL_DIR := build/formal
FORMAL_SBY ?= sby

# Wall-clock limit of one proof in seconds. A proof stopped at the limit fails.
FORMAL_LIMIT ?= 600

.PHONY: formal formal_open $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_OPEN))

# Proofs are independent, so 'make -j4 formal' runs four at a time
formal: $(addprefix check-formal-,$(FORMAL_PROOFS))
	@$(call summary,$(addprefix formal-,$(FORMAL_PROOFS)))

formal_open: $(addprefix check-formal-,$(FORMAL_OPEN))
	@$(call summary,$(addprefix formal-,$(FORMAL_OPEN)))

# A run counts only with the status its .sby expects, which is PASS except for a witness that
# must find its trace, so a failed, undecided, crashed or stopped run fails the target
$(addprefix formal-,$(filter-out $(CUT_PROOFS),$(FORMAL_PROOFS) $(FORMAL_OPEN))): formal-%: \
  dv/formal/%.sby
	@mkdir -p $(FORMAL_DIR)
	FORMAL_SBY=$(FORMAL_SBY) dv/formal/run.sh $< $(FORMAL_DIR)/$* $(FORMAL_LIMIT)

# Handshakes cut by a port reset, on a torn copy of each unit that dv/formal/cut/torn.tcl writes
# into build/formal/cut. CUT_RTL points the proofs at another copy of the RTL.
CUT_RTL ?= rtl

cut_load_buf_unit := gx_load_buf
cut_load_buf_inputs := load store_data
cut_load_buf_params := Depth=2 Width=4
cut_load_buf_files := $(CUT_RTL)/common/gx_load_buf.sv

cut_tgt_stage_unit := gx_conv_tgt_stage
cut_tgt_stage_inputs := in_r_valid in_r in_b_valid in_b
cut_tgt_stage_params := RWidth=4 BWidth=3
cut_tgt_stage_files := $(CUT_RTL)/common/gx_load_buf.sv $(CUT_RTL)/conv/gx_conv_tgt_stage.sv

$(addprefix formal-,$(CUT_PROOFS)): formal-%: dv/formal/cut/%.sby
	@mkdir -p $(FORMAL_DIR)/cut
	yosys -q -l $(FORMAL_DIR)/cut/$*.log -c dv/formal/cut/torn.tcl -- $(FORMAL_DIR)/cut \
	  $($*_unit) "$($*_inputs)" "$($*_params)" $($*_files)
	FORMAL_SBY=$(FORMAL_SBY) dv/formal/run.sh $< $(FORMAL_DIR)/$* $(FORMAL_LIMIT)

# The same properties as concurrent assertions, bound into the mesh testbench
SVA_TESTS := \
  sva_mesh_small_s0 \
  sva_mesh_small_s2 \
  sva_mesh_small_anchor \
  sva_mesh_small_anchor_toggle \
  sva_mesh_small_reset \
  sva_mesh_large_anchor

TESTS += $(SVA_TESTS)
.PHONY: $(addprefix test-,$(SVA_TESTS))

sva_sim = $(call mesh_sim,$(1),$(2),-f dv/formal/sva.f $(3))

test-sva_mesh_small_s0:
	$(call sva_sim,sva_mesh_small_s0,121,+define+GX_LINK_STAGES=0 +packets=400)
test-sva_mesh_small_s2:
	$(call sva_sim,sva_mesh_small_s2,122,+define+GX_LINK_STAGES=2 +packets=400)
test-sva_mesh_small_anchor:
	$(call sva_sim,sva_mesh_small_anchor,123,+anchor=1 +packets=400)
test-sva_mesh_small_anchor_toggle:
	$(call sva_sim,sva_mesh_small_anchor_toggle,124,+define+GX_LINK_STAGES=1 +anchor=2 \
	  +load=500 +packets=400)
test-sva_mesh_small_reset:
	$(call sva_sim,sva_mesh_small_reset,125,+reset_in_traffic=1 +anchor=1 +load=500)
test-sva_mesh_large_anchor:
	$(call sva_sim,sva_mesh_large_anchor,126,+define+GX_LARGE +anchor=1)

# Guadix-NoC lint, elaboration, tests, models and mutants

SHELL := bash
.DEFAULT_GOAL := all

# Lint and elaboration tops: mesh_large is dv/lint/gx_lint_mesh.f with top gx_lint_mesh
LINT_TOPS := noc_large noc_small mesh_large mesh_small common
lint_name = $(firstword $(subst _, ,$(1)))
lint_list = dv/lint/gx_lint_$(call lint_name,$(1)).f
lint_top = gx_lint_$(call lint_name,$(1))
lint_defines = $(if $(findstring _small,$(1)),+define+GX_SMALL)

# Register file macros, black boxes to elaboration
MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MACRO_MODELS := $(file < dv/models/models.f)

TESTS :=
MODELS :=

include tools/tools.mk
include $(wildcard dv/*/*.mk)

.PHONY: all lint elab test model mutants synth synth_small pnr equiv clean

all: lint elab test

# The shipped builds once more with SYNTHESIS defined. Without assertions, a
# reset net that logic samples can no longer hide behind their disable clauses.
# Signals that only assertions read are unused there, and the normal pass
# checks those.
LINT_SYNTH_TOPS := noc_large noc_small

lint: $(addprefix check-lint-,$(LINT_TOPS)) $(addprefix check-lint_synth-,$(LINT_SYNTH_TOPS))
	@$(call summary,$(addprefix lint-,$(LINT_TOPS)) $(addprefix lint_synth-,$(LINT_SYNTH_TOPS)))

elab: $(addprefix check-elab-,$(LINT_TOPS))
	@$(call summary,$(addprefix elab-,$(LINT_TOPS)))

# make -j starts the prerequisites of a goal in list order, so the long
# large-build tests go first, then every other top test of the large build, and
# the short tests fill the end. LONG_TESTS holds the longest, roughly in order
# of their processor time.
LONG_TESTS := \
  top_reset_edge_tgt_port_large \
  top_reset_edge_tgt_port_large_b \
  top_bound_one \
  top_reset_cut_async_r_large \
  top_reset_cut_async_b_large \
  top_reset_cut_tgt_r_first_large \
  top_reset_cut_tgt_r_mid_large \
  top_reset_cut_tgt_r_last_large \
  top_reset_cut_tgt_b_large \
  top_reset_cut_async_r_large_b \
  top_reset_cut_async_b_large_b \
  top_reset_cut_tgt_r_first_large_b \
  top_reset_cut_tgt_r_mid_large_b \
  top_reset_cut_tgt_r_last_large_b \
  top_reset_cut_tgt_b_large_b \
  top_large_random \
  top_narrow_wrap_large \
  top_reset_cut_init_ar_large \
  top_reset_cut_init_aw_large \
  top_reset_cut_init_w_mid_large \
  top_reset_cut_init_w_last_large \
  top_reset_cut_init_ar_large_b \
  top_reset_cut_init_aw_large_b \
  top_reset_cut_init_w_mid_large_b \
  top_reset_cut_init_w_last_large_b \
  top_bound_short \
  top_four_state_large \
  top_perf_large \
  top_reset_mesh_large \
  top_clock_spread_large \
  sweep_reset_large_tgt_1101 \
  top_qos_random_large_s6004 \
  top_crit_writes_large \
  top_reset_init_large \
  top_throughput_large \
  top_settings_large
TOP_LARGE_TESTS := $(foreach test,$(filter top_%,$(TESTS)),$(if $(findstring _large,$(test)),$(test)))
TEST_ORDER := $(LONG_TESTS) $(filter-out $(LONG_TESTS),$(TOP_LARGE_TESTS)) \
  $(filter-out $(LONG_TESTS) $(TOP_LARGE_TESTS),$(TESTS))

test: $(addprefix check-test-,$(TEST_ORDER))
	@stray='$(filter-out $(TESTS),$(LONG_TESTS))'; if [ -n "$$stray" ]; then \
	  echo "LONG_TESTS names tests that TESTS lacks: $$stray"; exit 1; fi
	@$(call summary,$(addprefix test-,$(TESTS)))

lint-%:
	$(call gx_lint_verilator,$(call lint_list,$*),$(call lint_top,$*),\
	  dv/lint/waivers.vlt -f dv/models/models.f $(call lint_defines,$*))
	$(call gx_lint_slang,$(call lint_list,$*),$(call lint_top,$*),\
	  -f dv/models/models.f $(call lint_defines,$*))

lint_synth-%:
	$(call gx_lint_verilator,$(call lint_list,$*),$(call lint_top,$*),\
	  dv/lint/waivers.vlt -f dv/models/models.f $(call lint_defines,$*) +define+SYNTHESIS -Wno-UNUSED)

elab-%:
	$(call gx_elab,$(call lint_list,$*),$(call lint_top,$*),$(call lint_defines,$*))

# One PASS or FAIL line per check, the log in build/checks
check-%:
	@mkdir -p build/checks
	@if $(MAKE) --no-print-directory $* >build/checks/$*.log 2>&1; then result=PASS; \
	else result=FAIL; fi; echo "$$result $(patsubst test-%,%,$*)" | tee build/checks/$*.result

summary = if [ -z "$(strip $(1))" ]; then echo "nothing to check"; exit 1; fi; \
  cat $(patsubst %,build/checks/%.result,$(1)) | \
  awk '{ count[$$1]++ } END { printf "%d passed, %d failed\n", count["PASS"], count["FAIL"]; \
  exit (count["FAIL"] > 0) }'

# Protocol models, outside CI
model: $(addprefix model-,$(MODELS))
	@if [ -z "$(strip $(MODELS))" ]; then echo "no models defined"; exit 1; fi

# Synthesis and timing of the large and small builds, outside CI
synth:
	$(call gx_synth,large,build/synth/large)

synth_small:
	$(call gx_synth,small,build/synth/small)

# Layout of the large build unit by unit, one at a time, outside CI
PNR_UNITS := router cfg local_link target conv_init64 conv_tgt512 rob initiator
EQUIV_RUNS := $(foreach unit,$(PNR_UNITS),synth-$(unit) routed-$(unit))
.NOTPARALLEL: pnr

pnr: $(addprefix check-pnr-,$(PNR_UNITS))
	@for unit in $(PNR_UNITS); do cat build/pnr/$$unit/summary.txt 2>/dev/null \
	  || echo "$$unit: no summary"; done
	@$(call summary,$(addprefix pnr-,$(PNR_UNITS)))

pnr-%:
	$(call gx_pnr,$*)

# Each unit's synthesized and routed netlists against its RTL, outside CI
equiv: $(addprefix check-equiv-,$(EQUIV_RUNS))
	@$(call summary,$(addprefix equiv-,$(EQUIV_RUNS)))

equiv-synth-%:
	$(call gx_equiv,$*,synth)

equiv-routed-%:
	$(call gx_equiv,$*,routed)

# Mutant table, each row on its own copy of the tree with its proof if it
# names one. MUTANTS limits the run to the rows it lists.
MUTANTS ?=

mutants:
	dv/mutants/run.sh dv/mutants/mutants.tsv $(MUTANTS)

clean:
	rm -rf build

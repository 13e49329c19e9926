# Verilator runs of the simulator's tests, and line and branch coverage from them

# The C++ compiles share the job server of make -jN with the runs.

# $(call gx_verilate,NAME,FILELIST,TOP,SEED,EXTRA)
gx_verilate = GX_VL_MAKE='$(MAKE)' dv/coverage/verilate.sh $(strip $(1)) $(strip $(2)) \
  $(strip $(3)) $(strip $(4)) $(5)

# Small builds, except the anchor testbench, which has the large mesh only, and
# one large-build top test. The known failures of dv/known_failures.txt are
# left out (anchor_target_on), because a run that fails here fails the goal.
# The lists of the testbenches included after this file are spelled out.
VL_TESTS := \
  top_large_random \
  $(ALLOC_TESTS) \
  $(filter-out anchor_target_on,$(ANCHOR_TESTS)) \
  common_ram_s1 \
  common_ram_s2 \
  common_sync_s1 \
  common_cross \
  local_link_random \
  local_link_deadlock \
  local_link_random_large \
  local_link_deadlock_large \
  mesh_small_s1 \
  mesh_small_hotspot \
  mesh_small_anchor \
  mesh_small_anchor_toggle \
  mesh_small_reset \
  mesh_zero_load_small \
  rob_small_random \
  rob_ooo \
  rob_full \
  rob_r6 \
  rob_decerr \
  rob_beat_err \
  rob_crit_reserve \
  rob_reset \
  rob_latency \
  rob_axi \
  rob_pick \
  target_small_random \
  target_zero_load \
  target_crit_first \
  target_merge \
  target_retid_full \
  target_retid_hold \
  target_staging_full \
  target_reset \
  target_errors \
  reset_r8_mesh \
  reset_r8_init \
  reset_r8_tgt \
  top_small_random \
  top_split_writes_small \
  top_split_writes_crit_small \
  top_qos_pass_small \
  top_qos_random_small \
  top_same_id_small \
  top_errors_small \
  top_rob_fill_small \
  top_narrow_wrap_small \
  top_clock_spread_small \
  top_s3_mesh_reset \
  top_reset_mesh \
  top_reset_init \
  top_reset_init_s302 \
  top_reset_tgt \
  top_reset_tgt_s301 \
  top_reset_tgt_s304 \
  top_settings_small

# One test of each testbench build, the longest compiles first. Every build
# finishes before the first run, because a run waiting on its build would hold
# a job that the compiles could use. A test whose build is not here builds
# when it runs.
VL_BUILDS := \
  top_large_random \
  top_small_random \
  anchor_target_off \
  target_small_random \
  rob_small_random \
  local_link_random_large \
  mesh_small_s1 \
  mesh_small_anchor \
  reset_r8_mesh \
  local_link_random \
  alloc_noanchor \
  rob_pick \
  common_ram_s1 \
  common_cross \
  common_sync_s1

.PHONY: verilate coverage vl-builds

# The test's own recipe, with the simulator swapped for Verilator
vl-%:
	@$(MAKE) --no-print-directory test-$* 'gx_sim=$$(gx_verilate)'

# The same, building only or running only. A failed build shows in the
# results of its runs.
vl-build-%:
	@mkdir -p build/checks
	@$(MAKE) --no-print-directory test-$* 'gx_sim=GX_VL_STEP=build $$(gx_verilate)' \
	  >build/checks/vl-build-$*.log 2>&1 || true
vl-run-%:
	@$(MAKE) --no-print-directory test-$* 'gx_sim=GX_VL_STEP=run $$(gx_verilate)'

vl-builds: $(addprefix vl-build-,$(VL_BUILDS))

$(addprefix check-vl-run-,$(VL_TESTS)): vl-builds

verilate: $(addprefix check-vl-run-,$(VL_TESTS))
	@$(call vl_times)
	@$(call summary,$(addprefix vl-run-,$(VL_TESTS)))

# Build and run times, wall clock and processor, in build/vl/times.txt
vl_times = cat build/vl/build/*/time.built build/vl/times/* >build/vl/times.txt 2>/dev/null; true

# One PASS or FAIL line per run, then one for each of the line and branch
# totals against GX_COVERAGE_THRESHOLD (90%), and the count of both. A run that
# fails or leaves no data fails the target. Run it with make -jN.
coverage: $(addprefix check-vl-run-,$(VL_TESTS))
	@$(call vl_times)
	@dv/coverage/report.sh $(VL_TESTS) >build/checks/coverage.log 2>&1; \
	  cp build/checks/coverage.log build/checks/coverage-lines.log; \
	  cp build/checks/coverage.log build/checks/coverage-branches.log; \
	  grep -v -E '^(PASS|FAIL) ' build/checks/coverage.log; \
	  grep -E '^(PASS|FAIL) ' build/checks/coverage.log; true
	@$(call summary,$(addprefix vl-run-,$(VL_TESTS)) coverage-lines coverage-branches)

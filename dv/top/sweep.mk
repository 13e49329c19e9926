# Seed sweep of the random top-level tests in both builds, outside CI: make -j3 seed_sweep

# Plusargs of each test kind and build, the same as its fixed-seed test in CI
SEED_ARGS_random_small := +test=random +txns=60
SEED_ARGS_random_large := +test=random_fill +txns=60 +max_out=32 +long_pct=60 +id_pool=24 +min_fills=2
SEED_ARGS_qos_random_small := +test=qos_random +txns=40 +rounds=3 +zero_load_check=1
SEED_ARGS_qos_random_large := +test=qos_random +txns=12 +rounds=2 +zero_load_check=1
SEED_ARGS_same_id_small := +test=same_id +rounds=6
SEED_ARGS_same_id_large := +test=same_id +rounds=2
SEED_ARGS_errors_small := +test=errors +txns=40
SEED_ARGS_errors_large := +test=errors +txns=8 +rounds=1
SEED_ARGS_split_writes_small := +test=split_writes
SEED_ARGS_split_writes_large := +test=split_writes +rounds=1 +ids=2
SEED_ARGS_split_crit_small := +test=split_writes +crit=1
SEED_ARGS_split_crit_large := +test=split_writes +crit=1 +rounds=1 +ids=2
SEED_ARGS_narrow_wrap_small := +test=narrow_wrap +txns=40
SEED_ARGS_narrow_wrap_large := +test=narrow_wrap +txns=12
SEED_ARGS_rob_fill_small := +test=rob_fill +rounds=4
SEED_ARGS_rob_fill_large := +test=rob_fill +rounds=1
SEED_ARGS_clock_spread_small := +test=clock_spread +clock_spread +txns=60
SEED_ARGS_clock_spread_large := +test=clock_spread +clock_spread +txns=16
SEED_ARGS_reset_mesh_small := +test=reset_mesh +txns=40 +rounds=3
SEED_ARGS_reset_mesh_large := +test=reset_mesh +txns=12 +rounds=2
SEED_ARGS_reset_init_small := +test=reset_initiator +txns=40 +rounds=3
SEED_ARGS_reset_init_large := +test=reset_initiator +txns=12 +rounds=2
SEED_ARGS_reset_tgt_small := +test=reset_target +txns=40 +rounds=3
SEED_ARGS_reset_tgt_large := +test=reset_target +txns=12 +rounds=2

SEED_KINDS := random qos_random same_id errors split_writes split_crit narrow_wrap rob_fill \
  clock_spread reset_mesh reset_init reset_tgt
SEED_BUILD_small = $(TOP_SMALL)
SEED_BUILD_large = $(TOP_LARGE)

# Seeds clear of every fixed seed in the other fragments. The QoS tests get more, and the
# neighbours of their CI seeds too, where a hang had been seen once.
SEED_SWEEP_SEEDS := $(shell seq 5001 5015)
SEED_SWEEP_QOS_SEEDS := $(shell seq 400 415) $(shell seq 5001 5030)
seed_list = $(if $(filter qos_random,$(1)),$(SEED_SWEEP_QOS_SEEDS),$(SEED_SWEEP_SEEDS))

SEED_SWEEP := $(foreach kind,$(SEED_KINDS),$(foreach build,small large,\
  $(addprefix seed_$(kind)_$(build)_,$(call seed_list,$(kind)))))

.PHONY: seed_sweep
seed_sweep: $(addprefix check-test-,$(SEED_SWEEP))
	@$(call summary,$(addprefix test-,$(SEED_SWEEP)))

# One kind at a time, for example make -j3 seed_sweep_qos_random
seed_sweep_%:
	@$(MAKE) --no-print-directory $(addprefix check-test-,$(filter seed_$*_small_% seed_$*_large_%,$(SEED_SWEEP)))
	@$(call summary,$(addprefix test-,$(filter seed_$*_small_% seed_$*_large_%,$(SEED_SWEEP))))

define seed_rule
test-seed_$(1)_$(2)_%:
	$$(call top_sim,seed_$(1)_$(2)_$$*,$$*,$$(SEED_BUILD_$(2)),$$(SEED_ARGS_$(1)_$(2)))
endef
$(foreach kind,$(SEED_KINDS),$(foreach build,small large,$(eval $(call seed_rule,$(kind),$(build)))))

# Critical class at the top: latency bound, preemption, regulator settings and latency capture

QOS_TESTS := \
  top_bound_short \
  top_bound_one \
  top_preempt_large \
  top_rate_zero_large \
  top_crit_behind_bulk_large \
  top_crit_writes_small \
  top_crit_writes_large \
  top_crit_back_to_back_small \
  top_crit_back_to_back_large \
  top_qos_random_small \
  top_qos_random_large

TESTS += $(QOS_TESTS)
.PHONY: bound $(addprefix test-,$(QOS_TESTS))

# The required critical load: four initiators at RATE 16 with 1- to 4-beat reads and writes to
# every DDR-port target, every other initiator saturating one DDR port
BOUND_LOAD := +test=bound +crit_nodes=4 +rate=16 +beats_min=1 +beats_max=4

# The full bound run, outside CI: at least 100,000 packets and 5,000 critical ones
bound:
	GX_SIM_TIMEOUT=21600 $(call top_sim,top_bound,401,$(TOP_LARGE),$(BOUND_LOAD) +packets=100000 +crit_goal=5000 +max_cycles=4000000 $(BOUND_FORCE_LARGE))

# The same load cut short for CI
test-top_bound_short:
	$(call top_sim,top_bound_short,402,$(TOP_LARGE),$(BOUND_LOAD) +packets=6000 $(BOUND_FORCE_LARGE))

# One critical initiator, the safety island, at the largest rate that this tree's capacities admit
test-top_bound_one:
	$(call top_sim,top_bound_one,410,$(TOP_LARGE),+test=bound +crit_nodes=1 +rate=6 +beats_min=1 +beats_max=4 +packets=4000 +crit_goal=120 $(BOUND_FORCE_LARGE))

# A critical flit between two data flits of a bulk packet on a mesh link and an injection link
test-top_preempt_large:
	$(call top_sim,top_preempt_large,403,$(TOP_LARGE),+test=preempt +txns=24 +rounds=2)

# Rate written to zero, then depth one, while critical packets wait (the design review, R7)
test-top_rate_zero_large:
	$(call top_sim,top_rate_zero_large,404,$(TOP_LARGE),+test=rate_zero)

# Critical writes behind bulk writes held in the mesh at a full target (the design review, R2)
test-top_crit_behind_bulk_large:
	$(call top_sim,top_crit_behind_bulk_large,407,$(TOP_LARGE),+test=crit_behind_bulk +rounds=2)

# Several critical writes and reads at one target behind bulk W bursts held by WREADY, then the
# critical write staging offered more than it holds
test-top_crit_writes_small:
	$(call top_sim,top_crit_writes_small,411,$(TOP_SMALL),+test=crit_writes +rounds=2 $(BOUND_FORCE_SMALL))
test-top_crit_writes_large:
	$(call top_sim,top_crit_writes_large,412,$(TOP_LARGE),+test=crit_writes +rounds=2 $(BOUND_FORCE_LARGE))

# Critical reads back to back, split reads and waiting critical writes at a bucket of one 16-beat
# charge, each piece's timestamp against the bucket rule (the design review, R12)
test-top_crit_back_to_back_small:
	$(call top_sim,top_crit_back_to_back_small,413,$(TOP_SMALL),+test=crit_back_to_back +rate=64)
test-top_crit_back_to_back_large:
	$(call top_sim,top_crit_back_to_back_large,415,$(TOP_LARGE),+test=crit_back_to_back +rate=64)

# Mixed classes with random regulators, errors and backpressure, and the capture registers
test-top_qos_random_small:
	$(call top_sim,top_qos_random_small,405,$(TOP_SMALL),+test=qos_random +txns=40 +rounds=3 +zero_load_check=1)
test-top_qos_random_large:
	$(call top_sim,top_qos_random_large,406,$(TOP_LARGE),+test=qos_random +txns=12 +rounds=2 +zero_load_check=1)

# Largest regulator rate that the bound admits in the bound run's traffic pattern, and the target
# capacities that the required load needs, outside CI. The capacities come from the package. Its
# critical read queue depth is the package's CritReadQueue, and the
# critical response staging share is fixed by the architecture.
cfg_field = $(shell awk '/gx_cfg_t $(1) = /{found=1} found && $$1 == "$(2):" {gsub(/[^0-9]/, "", $$2); print $$2; exit}' rtl/pkg/gx_pkg.sv)
cfg_read_queue = $(or $(call cfg_field,$(1),CritReadQueue),$(call cfg_field,$(1),RetIdShare))
CRIT_RESPONSE_SLOTS := 16

# Other sizes for the model, per build, to try them before the target has them. Given on the
# command line they also reach the bound and critical write tests, whose logs then say that the
# model's capacities were forced.
ADMIT_READ_QUEUE ?= $(call cfg_read_queue,GxCfgLarge)
ADMIT_WRITE_STAGE ?= $(call cfg_field,GxCfgLarge,WrStageCrit)
ADMIT_RESPONSE_SLOTS ?= $(CRIT_RESPONSE_SLOTS)
ADMIT_SMALL_READ_QUEUE ?= $(call cfg_read_queue,GxCfgSmall)
ADMIT_SMALL_WRITE_STAGE ?= $(call cfg_field,GxCfgSmall,WrStageCrit)
ADMIT_SMALL_RESPONSE_SLOTS ?= $(CRIT_RESPONSE_SLOTS)

forced_plusarg = $(if $(filter command line,$(origin $(1))),+$(2)=$($(1)))
BOUND_FORCE_LARGE = $(call forced_plusarg,ADMIT_READ_QUEUE,bound_read_queue) \
  $(call forced_plusarg,ADMIT_WRITE_STAGE,bound_write_stage) \
  $(call forced_plusarg,ADMIT_RESPONSE_SLOTS,bound_response_slots)
BOUND_FORCE_SMALL = $(call forced_plusarg,ADMIT_SMALL_READ_QUEUE,bound_read_queue) \
  $(call forced_plusarg,ADMIT_SMALL_WRITE_STAGE,bound_write_stage) \
  $(call forced_plusarg,ADMIT_SMALL_RESPONSE_SLOTS,bound_response_slots)

.PHONY: bound_admit
bound_admit:
	mkdir -p build/bound
	$(CC) -O2 -Wall -Idv/top -o build/bound/admit dv/top/gx_bound_admit.c dv/top/gx_bound.c -lm
	build/bound/admit 0 $(call cfg_field,GxCfgLarge,RetIdShare) $(ADMIT_READ_QUEUE) $(ADMIT_WRITE_STAGE) $(ADMIT_RESPONSE_SLOTS)
	build/bound/admit 1 $(call cfg_field,GxCfgSmall,RetIdShare) $(ADMIT_SMALL_READ_QUEUE) $(ADMIT_SMALL_WRITE_STAGE) $(ADMIT_SMALL_RESPONSE_SLOTS)

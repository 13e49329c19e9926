# Murphi protocol models, run by make model outside CI

MURPHI_BUILD := build/murphi
MURPHI_TIME_LIMIT := 300

# Each variant is dv/murphi/anchor.m with some constants replaced
MURPHI_VARIANTS := anchor anchor_stage1
murphi_consts_anchor :=
murphi_consts_anchor_stage1 := LinkStages=1 StageSlots=1 CheckLiveness=false

MODELS += $(MURPHI_VARIANTS)
.PHONY: $(addprefix model-,$(MURPHI_VARIANTS))

# The checker must exit 0 within the limit and say that it found no error.
# Every unreached cover and every liveness failure makes it exit 1.
define murphi_rules
model-$(1): dv/murphi/anchor.m
	@mkdir -p $(MURPHI_BUILD)
	cp dv/murphi/anchor.m $(MURPHI_BUILD)/$(1).m
	@for setting in $(murphi_consts_$(1)); do \
	  key=$$$${setting%%=*}; value=$$$${setting#*=}; \
	  sed -i "s/^  $$$$key: .*;/  $$$$key: $$$$value;/" $(MURPHI_BUILD)/$(1).m; \
	  grep -q "^  $$$$key: $$$$value;" $(MURPHI_BUILD)/$(1).m || { echo "$(1): no constant $$$$key"; exit 1; }; \
	done
	rumur --output $(MURPHI_BUILD)/$(1).c $(MURPHI_BUILD)/$(1).m
	cc -O2 -mcx16 -o $(MURPHI_BUILD)/$(1) $(MURPHI_BUILD)/$(1).c -lpthread
	@status=0; timeout $(MURPHI_TIME_LIMIT) $(MURPHI_BUILD)/$(1) >$(MURPHI_BUILD)/$(1).log 2>&1 || status=$$$$?; \
	grep -v '^	 thread ' $(MURPHI_BUILD)/$(1).log | grep -v 'further liveness constraints'; \
	if [ $$$$status -eq 124 ]; then echo "$(1): over the $(MURPHI_TIME_LIMIT) s limit"; exit 1; fi; \
	if [ $$$$status -ne 0 ]; then echo "$(1): checker exit $$$$status"; exit 1; fi; \
	grep -q 'No error found' $(MURPHI_BUILD)/$(1).log || { echo "$(1): no clean result"; exit 1; }
endef

$(foreach variant,$(MURPHI_VARIANTS),$(eval $(call murphi_rules,$(variant))))

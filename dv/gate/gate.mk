# Unit testbenches on routed netlists and the top testbench on the small
# build's synthesized netlist, from unknown values, outside CI

GATE_RUNS := noc_small_four_state router_mesh_large_s0 router_mesh_large_anchor \
  local_link_random_large local_link_deadlock_large

.PHONY: gate $(addprefix gate-,$(GATE_RUNS))

gate: $(addprefix check-gate-,$(GATE_RUNS))
	@$(call summary,$(addprefix gate-,$(GATE_RUNS)))

# The mesh keeps the RTL router at every node but one, so it gets a renamed copy
build/gate/gx_router_rtl.sv: rtl/router/gx_router.sv
	@mkdir -p $(dir $@)
	sed 's/^module gx_router$$/module gx_router_rtl/' $< >$@
	grep -q '^module gx_router_rtl$$' $@

ROUTER_NETLIST := build/pnr/router/flow/results/asap7/router/base/6_final.v
LOCAL_LINK_NETLIST := build/pnr/local_link/flow/results/asap7/local_link/base/6_final.v

gate-router_mesh_large_s0: build/gate/gx_router_rtl.sv $(ROUTER_NETLIST)
	$(call gx_gate_sim,$(patsubst gate-%,%,$@),dv/gate/router_gate.f,gx_mesh_tb,104,\
	  +define+GX_LARGE +target=mesh_large_s0)
gate-router_mesh_large_anchor: build/gate/gx_router_rtl.sv $(ROUTER_NETLIST)
	$(call gx_gate_sim,$(patsubst gate-%,%,$@),dv/gate/router_gate.f,gx_mesh_tb,113,\
	  +define+GX_LARGE +target=mesh_large_anchor +anchor=1)
gate-local_link_random_large: $(LOCAL_LINK_NETLIST)
	$(call gx_gate_sim,$(patsubst gate-%,%,$@),dv/gate/local_link_gate.f,gx_local_link_tb,32,\
	  +define+GX_LARGE +test=random +cycles=40000)
gate-local_link_deadlock_large: $(LOCAL_LINK_NETLIST)
	$(call gx_gate_sim,$(patsubst gate-%,%,$@),dv/gate/local_link_gate.f,gx_local_link_tb,34,\
	  +define+GX_LARGE +test=deadlock)

# The small build's netlist. Its timing is judged by make synth_small, and a
# missed clock still leaves a netlist to run, so only a synthesis that ends
# without its summary fails here.
NOC_SMALL_NETLIST := build/synth/small/gx_noc_small.v

$(NOC_SMALL_NETLIST): $(strip $(file < rtl/gx_noc.f)) dv/lint/gx_lint_noc.sv syn/gx_noc.sdc tools/synth.tcl
	$(call gx_synth,small,build/synth/small) || test -s build/synth/small/summary.txt
	test -s $@

# Random AXI traffic against the model, about 200 transactions, with every
# VALID, READY and APB output checked for X from reset on. The testbench is
# built without its probes of internal signals, which the netlist lacks.
gate-noc_small_four_state: $(NOC_SMALL_NETLIST)
	$(call gx_gate_sim,$(patsubst gate-%,%,$@),dv/gate/noc_small_gate.f,gx_noc_tb,220,\
	  dv/top/gx_model.c +define+GX_SMALL +define+GX_NO_PROBES +test=four_state +txns=50 \
	  +target=$(patsubst gate-%,%,$@))

$(ROUTER_NETLIST) $(LOCAL_LINK_NETLIST):
	@echo "$@ is missing, run make pnr-$(word 3,$(subst /, ,$@)) first"; exit 1

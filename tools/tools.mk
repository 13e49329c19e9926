# Simulator, lint and elaboration commands

GX_POPPY ?= poppy
GX_GATESYN ?= gatesyn
GX_VERILATOR ?= verilator
GX_SLANG ?= slang
export GX_POPPY

# $(call gx_sim,NAME,FILELIST,TOP,SEED,EXTRA)
# Two-state with every register drawn from SEED, assertions on, log in build/tests/NAME.log
gx_sim = tools/sim.sh $(strip $(1)) $(strip $(2)) $(strip $(3)) $(strip $(4)) $(5)

# $(call gx_sim_x,NAME,FILELIST,TOP,SEED,EXTRA)
# The same in four states: every register and memory starts at X
gx_sim_x = GX_SIM_FOUR_STATE=1 tools/sim.sh $(strip $(1)) $(strip $(2)) $(strip $(3)) $(strip $(4)) $(5)

# $(call gx_lint_verilator,FILELIST,TOP,EXTRA)
gx_lint_verilator = $(GX_VERILATOR) --lint-only -Wall --timing $(3) -f $(strip $(1)) \
  --top-module $(strip $(2))

# $(call gx_lint_slang,FILELIST,TOP,EXTRA)
gx_lint_slang = $(GX_SLANG) -q -Wextra -Werror $(3) -f $(strip $(1)) --top $(strip $(2))

# $(call gx_elab,FILELIST,TOP,EXTRA)
# MACROS stay black boxes, declared by their models in MACRO_MODELS
gx_elab = $(GX_GATESYN) lint --top $(strip $(2)) --rules chip --no-latches \
  $(addprefix --blackbox ,$(MACROS)) $(addprefix --ours ,$(MACRO_MODELS)) $(3) -f $(strip $(1))

# $(call gx_synth,BUILD,OUT_DIR)
# Synthesis and timing at the ASAP7 slow corner. Reports and summary.txt in
# OUT_DIR, which is emptied first so that no older report can stand in.
GX_SYNTH_THREADS ?= 4
gx_synth = rm -rf $(2) && mkdir -p $(2) && \
  if ! $(GX_GATESYN) tools/synth.tcl $(1) $(2) $(GX_SYNTH_THREADS) >$(2)/synth.log 2>&1; then \
    tail -n 20 $(2)/synth.log; echo "synthesis of the $(1) build failed"; exit 1; fi && \
  tools/synth_summary.sh $(2) $(1)

# $(call gx_pnr,UNIT)
# Synthesis and layout of one unit of the large build, reports read against the targets
gx_pnr = tools/pnr.sh $(strip $(1))

# $(call gx_equiv,UNIT,synth|routed)
gx_equiv = tools/eqcheck.sh $(strip $(1)) $(strip $(2))

# $(call gx_gate_sim,NAME,FILELIST,TOP,SEED,EXTRA)
# Four states from X with the platform's cell models, log in build/gate/NAME.log
gx_gate_sim = tools/gate_sim.sh $(strip $(1)) $(strip $(2)) $(strip $(3)) $(strip $(4)) $(5)

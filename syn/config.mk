# Layout of one unit of the large build on ASAP7: UNIT=router, initiator, rob,
# target, local_link, conv_init64, conv_tgt512 or cfg, with the netlist of our
# own synthesis in GX_NETLIST

ifeq ($(strip $(UNIT)),)
  $(error UNIT is not set)
endif
ifeq ($(strip $(GX_NETLIST)),)
  $(error GX_NETLIST is not set)
endif

export PLATFORM = asap7
export DESIGN_NAME = gx_unit_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SYNTH_NETLIST_FILES = $(GX_NETLIST)
export SDC_FILE = $(SYN_DIR)gx_units.sdc

# Register file macros
MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Setup at the slow corner, hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The local link and the configuration unit have more ports than the edge of
# a die at the usual utilisation takes, so their pins take every track and the
# local link gets a die far larger than its logic.
# The reorder buffer left 761 violations after detailed routing at 45%, most
# of them spacing and shorts beside its macros, so it gets more room.
ifeq ($(UNIT),local_link)
  export CORE_UTILIZATION = 10
else ifeq ($(UNIT),rob)
  export CORE_UTILIZATION = 30
else
  export CORE_UTILIZATION = 45
endif
ifneq ($(filter rob target,$(UNIT)),)
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)gx_units_macros.tcl
endif
ifneq ($(filter local_link cfg,$(UNIT)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
# The initiator converter's AR and AW pop has 8% of the period after the
# initiator's ready, and the hold buffers at that input left it 0.2 ps short,
# so its repairs aim 20 ps past zero.
ifeq ($(UNIT),conv_init64)
  export SETUP_SLACK_MARGIN = 20
endif
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

export POST_FLOORPLAN_TCL = $(SYN_DIR)gx_units_ports.tcl

# Resets are timed from the clock tree on, once placement has buffered them.
# The timer forgets its clear arc setting between stages, so every later stage
# that times sets it again.
export PRE_CTS_TCL = $(SYN_DIR)gx_units_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)gx_units_clear_arcs.tcl
export PRE_FINAL_REPORT_TCL = $(SYN_DIR)gx_units_clear_arcs.tcl

# Figures for the summary
export POST_FINAL_REPORT_TCL = $(SYN_DIR)gx_units_report.tcl

export NUM_CORES ?= 4

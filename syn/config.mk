# one layout config for every unit; UNIT, UNIT_NETLIST and WORK_HOME come from make pnr

export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE            = $(BCP_ROOT)/syn/bcp.sdc

# sram macros behind the memory wrappers
MACRO_NAMES = fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
# The register-file macros carry a wall of M4 pins on one edge, which needs
# room. The router left over 2,600 violations there with a 2 or 5 um halo,
# and 574 with 10 um.
export MACRO_PLACE_HALO = 10 10

# slow corner for synthesis and repair, both corners for timing
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION  ?= 40

# units with macros get more room around the macro pins
ifneq ($(filter $(UNIT),bcp_link_align bcp_decision bcp_readout_pipe bcp_derand),)
export CORE_UTILIZATION = 25
endif

# The sum engine has 6,807 port bits, which need a die perimeter of about
# 650 um at one pin every second track.
ifeq ($(UNIT),bcp_sum_engine)
export CORE_UTILIZATION = 12
endif
# At 40% the whole mapper left 9.3% of the die over the global router's
# capacity, in the wiring of its 72-to-1 selects.
ifeq ($(UNIT),bcp_tower_map)
export CORE_UTILIZATION = 30
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     ?= 0.55

export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0

export POST_FINAL_REPORT_TCL = $(BCP_ROOT)/tools/route_report.tcl

# one layout config for every unit; UNIT, UNIT_NETLIST and WORK_HOME come from make pnr

export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE            = $(BCP_ROOT)/syn/bcp.sdc
ifeq ($(UNIT),bcp_pulse_top)
export SDC_FILE            = $(BCP_ROOT)/syn/bcp_pulse.sdc
endif

# sram macros behind the memory wrappers
MACRO_NAMES = fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64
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
ifneq ($(filter $(UNIT),bcp_link_align bcp_side_align bcp_decision bcp_readout_pipe bcp_derand),)
export CORE_UTILIZATION = 25
endif

# The sum engine has 11,211 port bits with the raw image and the corrected
# RoI cores, which need a die perimeter of about 1,080 um at one pin every
# second track. Its 4,376 um2 of cells at 5% give about 1,200 um.
ifeq ($(UNIT),bcp_sum_engine)
export CORE_UTILIZATION = 5
endif
# The energy unit's 4,369 port bits need a die perimeter of about 420 um at the
# same pin spacing, against about 285 um for its 2,034 um2 of cells at 40%.
ifeq ($(UNIT),bcp_energy)
export CORE_UTILIZATION = 17
endif
# The shape unit's 9,672 port bits need a die perimeter of about 930 um at the
# same pin spacing, against about 680 um for its cells at 40%.
ifeq ($(UNIT),bcp_shape)
export CORE_UTILIZATION = 20
endif
# The pile-up unit's 24,111 port bits, the tower image three times and the
# strip image twice, need a die perimeter of about 2,320 um at one pin every
# second track. On that die of 641 um its tree reached 560 to 653 ps at WC,
# and the flow's hold repair stopped at its buffer limit with -449 ps left.
# Its pins therefore take every track, which needs about 1,160 um, and 13%
# gives a die of about 335 um.
ifeq ($(UNIT),bcp_pileup)
export CORE_UTILIZATION = 13
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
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

# Macros placed by hand in columns, pin edges toward the core, with a clear
# band of 4 um between each pin edge and the first row. The automatic placer
# turned pin edges to the die edge or to a neighbouring macro, which left
# hundreds of router violations at the aligner's register files.
ifneq ($(filter $(UNIT),bcp_link_align bcp_side_align bcp_readout_pipe bcp_derand),)
export MACRO_PLACEMENT_TCL = $(BCP_ROOT)/syn/macro_columns.tcl
export MACRO_ROWS_HALO_X   = 4
endif
ifneq ($(filter $(UNIT),bcp_link_align bcp_side_align),)
export MACRO_COLUMN_PAIRS = 1
endif

# The readout pipeline's 74 macros of 256x256, 30 of them for the strip
# pipeline memories and 3 for the side pipeline memory, take most of its area.
# At 40% the core is about 730 um high, which holds eight rows of 84 um, so
# they stand in ten columns.
ifeq ($(UNIT),bcp_readout_pipe)
export CORE_UTILIZATION   = 40
export MACRO_COLUMN_PAIRS = 4
endif

# The derandomizer's tree reached 860 ps on a core of about 476 um at 25%.
# At 42% the core is about 405 um, where the tree reached 396 ps before the
# side slices. Their nine result memories make 53 macros, and six columns
# would need nine rows of up to 46.8 um, so they stand in eight columns of
# seven.
ifeq ($(UNIT),bcp_derand)
export CORE_UTILIZATION   = 42
export MACRO_COLUMN_PAIRS = 3
endif

# Large units: the clock port mid-edge and a tree balanced to 30 ps. With the
# default 10% skew limit the tree ran to nine levels and 430 ps on the
# aligner, against 230 ps here, and every input paid the difference in hold
# buffers. The side aligner's first layout, with the default tree, reached
# 151 to 385 ps at WC.
ifneq ($(filter $(UNIT),bcp_link_align bcp_side_align bcp_derand bcp_readout_pipe bcp_pileup),)
export IO_CONSTRAINTS = $(BCP_ROOT)/syn/clock_pin.tcl
export CTS_ARGS       = -sink_clustering_enable -repair_clock_nets -max_skew 30 -max_slew 60
endif

# The control unit's 44 playback and spy buffers of the tower and strip links
# take most of its area. Eight columns of six, pins toward the core, fit a
# die of about 320 um at 40%, where six columns would need eight rows of
# 42 um. It takes the clock port and tree of the large units.
ifeq ($(UNIT),bcp_control)
export CORE_UTILIZATION    = 40
export MACRO_PLACEMENT_TCL = $(BCP_ROOT)/syn/macro_columns.tcl
export MACRO_ROWS_HALO_X   = 4
export MACRO_COLUMN_PAIRS  = 3
export IO_CONSTRAINTS      = $(BCP_ROOT)/syn/clock_pin.tcl
export CTS_ARGS            = -sink_clustering_enable -repair_clock_nets -max_skew 30 -max_slew 60
endif

# The data inputs of the derandomizer, the readout pipeline and the control
# unit meet macro write data pins a whole tree after their minimum input
# delay. With BUFx2 cells the hold repair stopped at its buffer limit, so it
# runs from hooks with the kit's hold buffers. The control unit closes hold
# with BUFx2 cells too, but with half as many buffers again. Routed wires took
# about 17 ps of hold at BC from the global-route estimate, hence the wider
# hold margin. The pile-up unit takes the same hooks, because 16,650 of its
# endpoints missed hold after the tree of its first layout. The side aligner
# takes them too, because the flow's hold repair stopped at its buffer limit
# there with -192 ps left at WC. So does the link aligner, whose inputs from the
# receivers start at 44.8 ps, because the flow's hold repair stopped at its
# buffer limit after the tree and after global routing and left -23.8 ps at BC.
ifneq ($(filter $(UNIT),bcp_derand bcp_readout_pipe bcp_control bcp_pileup bcp_side_align bcp_link_align),)
export HOLD_SLACK_MARGIN      = 25
export SKIP_CTS_REPAIR_TIMING = 1
export SKIP_INCREMENTAL_REPAIR = 1
export POST_CTS_TCL           = $(BCP_ROOT)/syn/hold_cts.tcl
export POST_GLOBAL_ROUTE_TCL  = $(BCP_ROOT)/syn/hold_grt.tcl
endif

# Routed wires took 82 ps of setup from the global-route estimate on the
# readout pipeline's path from s_jet_valid, whose minimum input delay is
# 49.6 ps, through hold buffers to jet_stage_reg, hence an aim of 80 ps. With
# the oldest-crossing-first copy order the path from s_aligned_index through
# hold buffers to stage_strip_reg lost 115 ps instead (+86 ps to -29 ps at
# WC), because the routed tree reached that register 149 ps sooner than the
# global-route estimate. Setup repair after the tree and after global routing
# therefore aims at 150 ps there.
ifeq ($(UNIT),bcp_readout_pipe)
export SETUP_SLACK_MARGIN = 150
endif

# The pile-up unit's first layout met setup at WC by 1 ps only, on the path
# from s_image_token through 17 hold buffers, the CEIL select and the ring
# adder to sum1_reg, so setup repair aims at 50 ps there.
ifeq ($(UNIT),bcp_pileup)
export SETUP_SLACK_MARGIN = 50
endif

# The pulse processor's three 256x64 memories stand in the two edge columns,
# pins toward the core. It takes the clock port and tree of the large units
# for its 20,035 registers.
ifeq ($(UNIT),bcp_pulse_top)
export MACRO_PLACEMENT_TCL = $(BCP_ROOT)/syn/macro_columns.tcl
export MACRO_ROWS_HALO_X   = 4
export MACRO_COLUMN_PAIRS  = 0
export IO_CONSTRAINTS      = $(BCP_ROOT)/syn/clock_pin.tcl
export CTS_ARGS            = -sink_clustering_enable -repair_clock_nets -max_skew 30 -max_slew 60
endif

# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME        ?= dtq_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)
export PROJECT_ROOT       ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES       = $(addprefix $(PROJECT_ROOT)/,$(shell grep -v '^+' $(PROJECT_ROOT)/rtl/dtq_top.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl/common
# SYNTH_LANES builds the top with fewer lanes, for runs that do not fit the full size
export VERILOG_DEFINES     = -DSYNTHESIS -DDTQ_FAKERAM $(if $(SYNTH_LANES),-DDTQ_NUM_LANES=$(SYNTH_LANES))
export SDC_FILE            = $(PROJECT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE     :=

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

FAKERAM_DIR                = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS     = $(FAKERAM_DIR)/lef/fakeram7_256x256.lef \
                             $(FAKERAM_DIR)/lef/fakeram7_256x32.lef \
                             $(FAKERAM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(FAKERAM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                             $(FAKERAM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                             $(FAKERAM_DIR)/lib/NLDM/fakeregfile_128x64.lib
# Constant tables (the 256-entry weight reciprocal) are inferred as ROMs and
# mapped to logic. RAMs above 4,096 bits are held to the wrappers by make elab.
export SYNTH_MEMORY_MAX_BITS = 8192
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

export CORE_UTILIZATION   ?= 40
export PLACE_DENSITY      ?= 0.55

# =============================================================================
# Per-unit floorplans
# =============================================================================
# A die sized from its pins rather than its cells: die side and core edge in
# um, and pin spacing in tracks, with pins on two layers per edge
define pin_sized_die
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 $(1) $(1)
export CORE_AREA           = 1.08 1.08 $(2) $(2)
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance $(3) -min_distance_in_tracks
endef

# The job queue has 3,203 port bits. The pin placer fills the slots nearest
# their logic first, so on a die sized from the cell area the scaling-list
# feedthrough (sl_rd_list_i to disp_list_o) took every slot of M5 and M7
# along 70 um of one edge, beside the parameter macros. The die is sized from
# the pins instead: at one pin per four tracks on two layers per edge there
# are 9.1 slots per um of edge, and a 140 um die gives about 5,000 slots, so
# the pins fill two thirds of them and a full stretch carries half the wires
# it did. The wider macro halo keeps the macro pins, which sit on one side,
# clear of the port pins at the die edge.
# Parameter inputs are written into the parameter register files straight
# from their ports. Those macros have a 50 ps hold time, and after detailed
# routing their clock pins came 10 ps after the port reference, so with the
# unit's 25 ps input hold budget hold missed by -18 ps although global
# routing had shown none. Hold is repaired with a margin.
ifeq ($(DESIGN_NAME),dtq_job_queue)
$(eval $(call pin_sized_die,140,138.92,4))
export MACRO_PLACE_HALO    = 6 6
export HOLD_SLACK_MARGIN   = 30
endif

# The lane slot has 2,605 port bits, mostly the scaling list and the tile
# it passes to the loop, and on a die sized at 40% utilization the pin
# placer had 2,484 slots on M4 and M5. Pins go on two layers per edge
# instead, and the die is sized at 30%, which gives about 5,000 slots and
# keeps the die small.
ifeq ($(DESIGN_NAME),dtq_lane_slot)
export CORE_UTILIZATION    = 30
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
endif

# The tile stream has 4,492 port bits, mostly the six lanes' ring data and
# written flags and the job view, and on a die sized from its cells the pin
# placer had 2,604 slots. Its die is sized from the pins instead, with pins
# two tracks apart on two layers per edge. That gives 18.2 slots per um of
# edge, and a 100 um die has 7,176 slots, so the pins fill 63% of them.
# With pins four tracks apart the die had to be 185 um wide, and detailed
# routing of its long port wires ran out of memory at 16 GB.
ifeq ($(DESIGN_NAME),dtq_out_tile_stream)
$(eval $(call pin_sized_die,100,98.92,2))
endif

# The coefficient reader has 2,338 port bits, mostly the page table, its
# two slots' tiles and the held and read tiles that both of its walkers
# take. A die sized from its cells at 40% would be about 60 um wide, where
# the pin placer has about 2,400 slots on M4 and M5, so the pins would
# fill nearly all of them. Its die is set at 60 um with pins two tracks
# apart on two layers per edge, as the tile stream's are, which gives
# about 4,200 slots, so the pins fill 55% of them.
ifeq ($(DESIGN_NAME),dtq_coef_reader)
$(eval $(call pin_sized_die,60,58.92,2))
endif

# The result ring's register files have a 50 ps hold time at their read
# enable, and their clock pins sit about 20 ps later on the tree than the
# flops that drive them, so hold is repaired with a margin here. With the
# default clock tree one leaf buffer drove the clock pins of four macros
# (121 fF, 350 ps of slew), a macro's clock came 147 ps after that buffer,
# and a read address missed hold at the fast corner by -1.4 ps after detailed
# routing. Each macro gets its own leaf, as in the survivor memory.
ifeq ($(DESIGN_NAME),dtq_out_ring)
export HOLD_SLACK_MARGIN   = 20
export CTS_ARGS            = -sink_clustering_enable -repair_clock_nets \
                             -macro_clustering_size 2 -macro_clustering_max_diameter 5
endif

# The survivor memory's 36 register files stand in rows along the die edges,
# 4 um apart, with their clock pins at the corner nearest the edge. With the
# 2 um halo those channels held no cell rows, so each leaf buffer of four
# clock pins stood 30 to 50 um from them, and global routing took two of
# these leaf nets around the macros on the lower layers. Those macros were
# clocked about 200 ps after the write copy registers at the fast corner,
# and hold repair stopped at -120 ps. A 4 um side halo leaves a row in each
# channel beside the pins. Each macro gets its own leaf buffer, which also
# gives the macro tree a second level, so no branch net spans half the die.
# Hold is repaired with the result ring's margin, and nets 20% below the
# slew limit, as the metric unit's are.
ifeq ($(DESIGN_NAME),dtq_survivor_mem)
export MACRO_PLACE_HALO    = 4 2
export CTS_ARGS            = -sink_clustering_enable -repair_clock_nets \
                             -macro_clustering_size 2 -macro_clustering_max_diameter 5
export HOLD_SLACK_MARGIN   = 20
export SLEW_MARGIN         = 20
endif

# The metric unit's hold is repaired with the result ring's margin, since
# its global-route hold slack is about what detailed routing takes. Its
# nets are repaired 20% below the slew limit and held to a fanout of 24
# (set_max_fanout in constraint.sdc), because a resizer buffer that drove 89
# inputs came out of detailed routing over the slew limit.
ifeq ($(DESIGN_NAME),dtq_out_metric)
export HOLD_SLACK_MARGIN   = 20
export SLEW_MARGIN         = 20
export MAX_FANOUT          = 24
endif

# The reset synchronizer's nine cells give a die of a few rows at 40%
# utilization, where detailed placement found no site for its flip-flops, so
# its die is set from the pin-sized floorplan at 10 um
ifeq ($(DESIGN_NAME),dtq_rst_sync)
$(eval $(call pin_sized_die,10,8.92,4))
endif

# Per-corner slack and unrouted nets, written after the flow's final report
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/corner_report.tcl

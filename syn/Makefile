# =============================================================================
# Makefile : synthesis, timing and layout through the OpenROAD flow
# =============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -eo pipefail -c
PROJECT_ROOT := $(abspath ..)
DESIGN_NAME  ?= dtq_top
SYN_HOME     ?= $(PROJECT_ROOT)/build/syn
WORK_HOME    ?= $(SYN_HOME)/$(DESIGN_NAME)
NUM_CORES    ?= $(shell nproc)
ORFS          = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
                NUM_CORES=$(NUM_CORES) PROJECT_ROOT=$(PROJECT_ROOT)
RESULTS       = results/asap7/$(1)/base/1_2_yosys.v
STAT          = reports/asap7/$(1)/base/synth_stat.txt
LANE_HOME     = $(SYN_HOME)/dtq_lane

# Six flattened lanes do not fit this machine's memory, so dtq_top is built
# bottom up: the lane on its own, then the top with the lane as a black box,
# and the two netlists are linked for timing. Area and cells of the whole
# design are the top's own plus six times the lane's.
ifeq ($(DESIGN_NAME),dtq_top)
NETLISTS      = $(WORK_HOME)/dtq_top_linked.v $(LANE_HOME)/$(call RESULTS,dtq_lane)
else
NETLISTS      = $(WORK_HOME)/$(call RESULTS,$(DESIGN_NAME))
endif

.PHONY: synth sta pnr

# The flow is stopped at the netlist, because its database step cannot read
# the top's black-box lanes
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
ifeq ($(DESIGN_NAME),dtq_top)
	$(ORFS) DESIGN_NAME=dtq_lane WORK_HOME=$(LANE_HOME) $(LANE_HOME)/$(call RESULTS,dtq_lane)
	$(ORFS) DESIGN_NAME=dtq_top WORK_HOME=$(WORK_HOME) SYNTH_BLACKBOXES=dtq_lane \
	  SYNTH_HIERARCHICAL=0 $(WORK_HOME)/$(call RESULTS,dtq_top)
	perl -0pe 's/\bdtq_lane #\((?:[^()]|\([^()]*\))*\)/dtq_lane/g' \
	  $(WORK_HOME)/$(call RESULTS,dtq_top) > $(WORK_HOME)/dtq_top_linked.v
else
	$(ORFS) DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK_HOME) $(WORK_HOME)/$(call RESULTS,$(DESIGN_NAME))
endif
	$(MAKE) sta

# The lane instances lose their parameter values above, because the timing
# reader takes none on a cell; every value is the lane's default but LaneId,
# which only sets a field that the output unit checks in simulation.
sta:
	@for f in $(NETLISTS); do test -f $$f || { echo "sta: missing netlist $$f"; exit 1; }; done
	DESIGN_NAME=$(DESIGN_NAME) NETLISTS="$(NETLISTS)" PROJECT_ROOT=$(PROJECT_ROOT) \
	  sta -no_init -exit $(PROJECT_ROOT)/syn/sta.tcl | tee $(WORK_HOME)/sta.log
	grep -q '^wns' $(WORK_HOME)/sta.log
	grep -q '^unit ' $(WORK_HOME)/sta.log
	grep -H 'Chip area for \(top \)\?module\|^ *[0-9]* *[0-9.E+]* cells$$\|fake' \
	  $(WORK_HOME)/$(call STAT,$(DESIGN_NAME)) \
	  $(if $(filter dtq_top,$(DESIGN_NAME)),$(LANE_HOME)/$(call STAT,dtq_lane)) \
	  | grep -v submodules | tee $(WORK_HOME)/area.log

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(ORFS) DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK_HOME)

# =============================================================================
# Makefile : synthesis, timing and layout through the OpenROAD flow
# =============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -eo pipefail -c
PROJECT_ROOT := $(abspath ..)
DESIGN_NAME  ?= dtq_top
WORK_HOME    ?= $(PROJECT_ROOT)/build/syn/$(DESIGN_NAME)
NUM_CORES    ?= $(shell nproc)
ORFS          = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
                DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK_HOME) NUM_CORES=$(NUM_CORES) \
                PROJECT_ROOT=$(PROJECT_ROOT)
NETLIST       = $(WORK_HOME)/results/asap7/$(DESIGN_NAME)/base/1_2_yosys.v

.PHONY: synth sta pnr

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(ORFS) synth
	$(MAKE) sta

sta:
	@test -f $(NETLIST) || { echo "sta: missing netlist $(NETLIST)"; exit 1; }
	DESIGN_NAME=$(DESIGN_NAME) NETLIST=$(NETLIST) PROJECT_ROOT=$(PROJECT_ROOT) \
	  sta -no_init -exit $(PROJECT_ROOT)/syn/sta.tcl | tee $(WORK_HOME)/sta.log
	grep -q '^wns' $(WORK_HOME)/sta.log

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(ORFS)

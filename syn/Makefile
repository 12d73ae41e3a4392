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
ACCT_HOME     = $(SYN_HOME)/dtq_rate_acct

# Six flattened lanes do not fit this machine's memory, so dtq_top is built
# bottom up: the lane and the rate accountant on their own, then the top with
# both as black boxes, and the netlists are linked for timing. The accountant
# is built apart because the front end gives each instance its own module, so
# the top would map all six copies, and it takes no parameters, so one netlist
# serves them all. Hierarchical synthesis of the top by module size fails on
# the black-box lane, which has no cost. Area and cells of the whole design
# are the top's own plus six times the lane's and six times the accountant's.
ifeq ($(DESIGN_NAME),dtq_top)
NETLISTS      = $(WORK_HOME)/dtq_top_linked.v $(LANE_HOME)/$(call RESULTS,dtq_lane) \
                $(ACCT_HOME)/$(call RESULTS,dtq_rate_acct)
else
NETLISTS      = $(WORK_HOME)/$(call RESULTS,$(DESIGN_NAME))
endif

.PHONY: synth netlists synth-lane synth-acct synth-top flow-home sta pnr pnr-corners

synth: netlists
	$(MAKE) sta

# The flow is stopped at the netlist, because its database step cannot read
# the top's black-box lanes. The three parts of dtq_top are independent, so
# make -j2 netlists builds two at a time.
ifeq ($(DESIGN_NAME),dtq_top)
netlists: synth-lane synth-acct synth-top
else
netlists: flow-home
	$(ORFS) DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK_HOME) $(WORK_HOME)/$(call RESULTS,$(DESIGN_NAME))
endif

synth-lane: flow-home
	$(ORFS) DESIGN_NAME=dtq_lane WORK_HOME=$(LANE_HOME) $(LANE_HOME)/$(call RESULTS,dtq_lane)

synth-acct: flow-home
	$(ORFS) DESIGN_NAME=dtq_rate_acct WORK_HOME=$(ACCT_HOME) $(ACCT_HOME)/$(call RESULTS,dtq_rate_acct)

synth-top: flow-home
	$(ORFS) DESIGN_NAME=dtq_top WORK_HOME=$(WORK_HOME) SYNTH_BLACKBOXES="dtq_lane dtq_rate_acct" \
	  SYNTH_HIERARCHICAL=0 $(WORK_HOME)/$(call RESULTS,dtq_top)
	perl -0pe 's/\b(dtq_lane|dtq_rate_acct) #\((?:[^()]|\([^()]*\))*\)/$$1/g' \
	  $(WORK_HOME)/$(call RESULTS,dtq_top) > $(WORK_HOME)/dtq_top_linked.v

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "syn: FLOW_HOME is not set"; exit 1; }

# The lane and accountant instances lose their parameter values above,
# because the timing reader takes none on a cell. The accountant's are all
# local constants, and every value of the lane's is its default but LaneId,
# which only sets a field that the output unit checks in simulation.
sta:
	@for f in $(NETLISTS); do test -f $$f || { echo "sta: missing netlist $$f"; exit 1; }; done
	grep -H 'Chip area for \(top \)\?module\|^ *[0-9]* *[0-9.E+]* cells$$\|fake' \
	  $(WORK_HOME)/$(call STAT,$(DESIGN_NAME)) \
	  $(if $(filter dtq_top,$(DESIGN_NAME)),$(LANE_HOME)/$(call STAT,dtq_lane) \
	    $(ACCT_HOME)/$(call STAT,dtq_rate_acct)) \
	  | grep -v submodules | tee $(WORK_HOME)/area.log
	DESIGN_NAME=$(DESIGN_NAME) NETLISTS="$(NETLISTS)" PROJECT_ROOT=$(PROJECT_ROOT) \
	  sta -no_init -exit $(PROJECT_ROOT)/syn/sta.tcl | tee $(WORK_HOME)/sta.log
	grep -q '^check PASS' $(WORK_HOME)/sta.log

# dtq_top is laid out unit by unit, since no single layout of it fits: the
# blocks that route whole, the parts of those that do not, and then those
# blocks whole. Units go one at a time, because detailed routing takes most
# of the memory, and a unit that fails does not stop the rest.
PNR_UNITS  ?= dtq_rst_sync dtq_regs dtq_table_loader dtq_table_store dtq_qp_scale \
              dtq_job_queue dtq_coef_pages dtq_coef_reader dtq_coef_writer \
              dtq_lane_slot dtq_cand_setup dtq_dequant dtq_group_tree dtq_survivor_mem \
              dtq_traceback dtq_trellis_ts dtq_trellis_rec dtq_out_tile_stream \
              dtq_out_metric dtq_out_ring dtq_acct_cg dtq_acct_settle \
              dtq_trellis_front dtq_trellis_acs dtq_trellis_edge dtq_group_cost \
              dtq_acct_tile dtq_rate_est \
              dtq_cand_gen dtq_coef_buf dtq_group_dec dtq_rate_acct dtq_trellis
PNR_FAILED  = $(SYN_HOME)/pnr_failed.txt

# PNR_TARGET stops the flow at a step (grt), and a later run goes on from it
ifeq ($(DESIGN_NAME),dtq_top)
$(if $(filter dtq_top,$(PNR_UNITS)),$(error PNR_UNITS must not hold dtq_top))
pnr: flow-home
	@mkdir -p $(SYN_HOME) && rm -f $(PNR_FAILED)
	for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr DESIGN_NAME=$$unit WORK_HOME=$(SYN_HOME)/$$unit || echo $$unit >> $(PNR_FAILED); \
	done
ifeq ($(PNR_TARGET),)
	python3 layout_report.py $(addprefix $(SYN_HOME)/,$(PNR_UNITS)) || echo report >> $(PNR_FAILED)
endif
	@test ! -f $(PNR_FAILED) || { echo "pnr: failed:" $$(cat $(PNR_FAILED)); exit 1; }
else
pnr: flow-home
	$(ORFS) DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK_HOME) $(PNR_TARGET)
endif

# 6_corners.rpt again from a finished layout's final database, without a flow step
pnr-corners: flow-home
	@test $(DESIGN_NAME) != dtq_top || { echo "pnr-corners: DESIGN_NAME names the unit"; exit 1; }
	@test -f $(WORK_HOME)/results/asap7/$(DESIGN_NAME)/base/6_final.odb || \
	  { echo "pnr-corners: no final database in $(WORK_HOME)"; exit 1; }
	$(ORFS) DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK_HOME) run \
	  RUN_SCRIPT=$(PROJECT_ROOT)/syn/corner_report.tcl RUN_LOG_NAME_STEM=6_corners

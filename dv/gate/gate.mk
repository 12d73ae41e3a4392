# =============================================================================
# gate.mk : gate-level runs of the synthesized netlist
# =============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -eo pipefail -c
GATE_BUILD   ?= build/gate
GATE_LANES   ?= 1
GATE_JOBS    ?= 2
GATE_TEST    ?= smoke
GATE_SEED    ?= 1
GATE_TIMEOUT ?= 3600

GATE_DIR     := $(abspath $(GATE_BUILD))
SYN_HOME     ?= build/syn
GATE_SYN     := $(GATE_DIR)/syn
LANE_HOME    ?= $(GATE_SYN)/dtq_lane
GATE_TOP_V   := $(GATE_SYN)/dtq_top/dtq_top_linked.v
GATE_LANE_V  := $(LANE_HOME)/results/asap7/dtq_lane/base/1_2_yosys.v
GATE_DEFINES := +define+DTQ_NUM_LANES=$(GATE_LANES)

ASAP7_CELLS  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_COMB   := $(addprefix $(ASAP7_CELLS)/asap7sc7p5t_,AO_RVT_TT_201020.v OA_RVT_TT_201020.v \
                  SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v)
ASAP7_SEQ    := $(ASAP7_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v
FAKERAM_V    := dv/gate/dtq_fakeram_models.v
RTL_PKGS     := rtl/dtq_pkg.sv rtl/lane/dtq_group_pkg.sv rtl/lane/dtq_tpl_pkg.sv \
                rtl/lane/dtq_cand_pkg.sv

.PHONY: gate-synth gate-synth-lane gate-synth-top gate-reset gate-reset-jobq gate-smoke

# -----------------------------------------------------------------------------
# Netlist of the reduced top, built bottom up like make synth
# -----------------------------------------------------------------------------
# The top step is run here rather than through syn/Makefile, so that a lane
# netlist in LANE_HOME (from make synth, say) is read as it is. The lane is
# synthesized into this build only when no netlist is found there.
GATE_CORES   ?= 4
GATE_ORFS     = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                PROJECT_ROOT=$(CURDIR) NUM_CORES=$(GATE_CORES) SYNTH_LANES=$(GATE_LANES)
GATE_TOP_RAW := $(GATE_SYN)/dtq_top/results/asap7/dtq_top/base/1_2_yosys.v

gate-synth: gate-synth-lane gate-synth-top

gate-synth-lane:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	if [ -f $(GATE_LANE_V) ]; then \
	  echo "gate: lane netlist $(GATE_LANE_V)"; \
	else \
	  $(GATE_ORFS) DESIGN_NAME=dtq_lane WORK_HOME=$(LANE_HOME) $(GATE_LANE_V); \
	fi

# The perl step drops the lane's parameter list from its instance, as the
# linking step of syn/Makefile does, because the lane netlist is the
# default-parameter module.
gate-synth-top:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	$(GATE_ORFS) DESIGN_NAME=dtq_top WORK_HOME=$(GATE_SYN)/dtq_top SYNTH_BLACKBOXES=dtq_lane \
	  SYNTH_HIERARCHICAL=0 $(GATE_TOP_RAW)
	perl -0pe 's/\bdtq_lane #\((?:[^()]|\([^()]*\))*\)/dtq_lane/g' $(GATE_TOP_RAW) > $(GATE_TOP_V)
	grep -c '^ *dtq_lane ' $(GATE_TOP_V)

$(GATE_TOP_V) $(GATE_LANE_V):
	@echo "gate: missing netlist $@, run make gate-synth first"; exit 1

# -----------------------------------------------------------------------------
# Reset from X in Icarus, with the platform's own cell models
# -----------------------------------------------------------------------------
gate-reset: $(GATE_TOP_V) $(GATE_LANE_V)
	@mkdir -p $(GATE_DIR)/reset
	iverilog -g2012 -o $(GATE_DIR)/reset/dtq_gate_reset.vvp -s dtq_gate_reset_tb \
	  dv/gate/dtq_gate_reset_tb.v $(FAKERAM_V) $(GATE_TOP_V) $(GATE_LANE_V) \
	  $(ASAP7_COMB) $(ASAP7_SEQ) > $(GATE_DIR)/reset/build.log 2>&1 || \
	  (tail -20 $(GATE_DIR)/reset/build.log; exit 1)
	timeout $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/reset/dtq_gate_reset.vvp \
	  > $(GATE_DIR)/reset/run.log 2>&1 || (tail -20 $(GATE_DIR)/reset/run.log; exit 1)
	grep -v '^warning: ' $(GATE_DIR)/reset/run.log | tail -20
	grep -q '^PASS gate_reset$$' $(GATE_DIR)/reset/run.log

# The job queue alone, from make synth DESIGN_NAME=dtq_job_queue, for a quick
# run on a netlist of about 27,000 cells
JOBQ_V       := $(abspath $(SYN_HOME))/dtq_job_queue/results/asap7/dtq_job_queue/base/1_2_yosys.v

gate-reset-jobq:
	@test -f $(JOBQ_V) || { echo "gate: missing netlist $(JOBQ_V)"; exit 1; }
	@mkdir -p $(GATE_DIR)/reset_jobq
	iverilog -g2012 -o $(GATE_DIR)/reset_jobq/dtq_gate_jobq_reset.vvp -s dtq_gate_jobq_reset_tb \
	  dv/gate/dtq_gate_jobq_reset_tb.v $(FAKERAM_V) $(JOBQ_V) $(ASAP7_COMB) $(ASAP7_SEQ) \
	  > $(GATE_DIR)/reset_jobq/build.log 2>&1 || (tail -20 $(GATE_DIR)/reset_jobq/build.log; exit 1)
	timeout $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/reset_jobq/dtq_gate_jobq_reset.vvp \
	  > $(GATE_DIR)/reset_jobq/run.log 2>&1 || (tail -20 $(GATE_DIR)/reset_jobq/run.log; exit 1)
	grep -v '^warning: ' $(GATE_DIR)/reset_jobq/run.log | tail -20
	grep -q '^PASS gate_jobq_reset$$' $(GATE_DIR)/reset_jobq/run.log

# -----------------------------------------------------------------------------
# One top-level test on the netlist in Verilator
# -----------------------------------------------------------------------------
# The flip-flops come from dtq_gate_seq_cells.v in place of the platform's
# sequential models, whose timing-check nets Verilator leaves undriven.
GATE_TB      := $(GATE_DIR)/tb
GATE_TB_BIN  := $(GATE_TB)/obj/dtq_tb
GATE_MODEL_C := $(filter-out dv/model/test_%.c,$(wildcard dv/model/*.c))
GATE_MODEL_O := $(patsubst dv/model/%.c,$(GATE_TB)/model/%.o,$(GATE_MODEL_C))
GATE_VLTSTD   = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

$(GATE_TB)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	mkdir -p $(GATE_TB)/model
	gcc -O2 -std=c11 -Idv/model -I$(GATE_VLTSTD) -c $< -o $@

$(GATE_TB)/dtq_top_netlist.v: $(GATE_TOP_V)
	mkdir -p $(GATE_TB)
	sed 's/^module dtq_top(/module dtq_top_netlist(/' $< > $@
	grep -q '^module dtq_top_netlist(' $@

$(GATE_TB_BIN): $(GATE_TB)/dtq_top_netlist.v $(GATE_LANE_V) $(GATE_MODEL_O) \
                dv/gate/dtq_gate_top.sv dv/gate/dtq_gate_seq_cells.v $(FAKERAM_V)
	rm -f $@
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --timescale 1ns/1ps --top-module dtq_tb_top -Irtl/common -Idv/tb -Idv/model \
	  +define+DTQ_TB_MODEL $(GATE_DEFINES) -j $(GATE_JOBS) -CFLAGS -O1 \
	  --Mdir $(GATE_TB)/obj -o dtq_tb \
	  $(RTL_PKGS) dv/gate/dtq_gate_top.sv $(GATE_TB)/dtq_top_netlist.v $(GATE_LANE_V) \
	  $(FAKERAM_V) dv/gate/dtq_gate_seq_cells.v $(ASAP7_COMB) \
	  dv/tb/dtq_tb_if.sv dv/tb/dtq_tb_pkg.sv dv/tb/dtq_tb_top.sv $(abspath $(GATE_MODEL_O)) \
	  > $(GATE_TB)/build.log 2>&1 || (tail -40 $(GATE_TB)/build.log; exit 1)

gate-smoke: $(GATE_TB_BIN)
	$(MAKE) -f dv/tb.mk tb-images
	timeout $(GATE_TIMEOUT) $(GATE_TB_BIN) +test=$(GATE_TEST) +seed=$(GATE_SEED) \
	  > $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log 2>&1 || \
	  (tail -20 $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log; exit 1)
	tail -5 $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log
	grep -q '^PASS $(GATE_TEST)$$' $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log

# =============================================================================
# gate.mk : gate-level runs of the synthesized netlist
# =============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -eo pipefail -c
GATE_BUILD   ?= build/gate
GATE_LANES   ?= 1
GATE_JOBS    ?= 4
GATE_SPLIT   ?= 20000
GATE_GROUPS  ?= 64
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
	/usr/bin/time -v -o $(GATE_DIR)/reset/build.time \
	  iverilog -g2012 -o $(GATE_DIR)/reset/dtq_gate_reset.vvp -s dtq_gate_reset_tb \
	  dv/gate/dtq_gate_reset_tb.v $(FAKERAM_V) $(GATE_TOP_V) $(GATE_LANE_V) \
	  $(ASAP7_COMB) $(ASAP7_SEQ) > $(GATE_DIR)/reset/build.log 2>&1 || \
	  (tail -20 $(GATE_DIR)/reset/build.log; exit 1)
	/usr/bin/time -v -o $(GATE_DIR)/reset/run.time \
	  timeout $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/reset/dtq_gate_reset.vvp \
	  > $(GATE_DIR)/reset/run.log 2>&1 || (tail -20 $(GATE_DIR)/reset/run.log; exit 1)
	grep -v '^warning: ' $(GATE_DIR)/reset/run.log | tail -20
	grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/reset/build.time $(GATE_DIR)/reset/run.time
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
# Verilator stayed in its module inliner on the one-lane top's 311,628 cell
# instances and did not get past it in 25 minutes, so Yosys first flattens
# each netlist and its cell models into plain gates. The top and the lane
# are flattened in two runs, with the lane a black box in the first, to keep
# each run's memory down (4.0 GB for the one-lane top, more than 8.6 GB for
# the lane). The combinational models are the platform's, with their UDPs
# and specify blocks removed, and the flip-flops come from
# dtq_gate_seq_cells.v, because the platform's own take data and clock
# through timing-check nets that Yosys and Verilator leave undriven. Logic
# that reaches no port or macro is removed.
GATE_TB      := $(GATE_DIR)/tb
GATE_TB_BIN  := $(GATE_TB)/obj/dtq_tb
GATE_FLAT_V  := $(GATE_TB)/dtq_top_flat.v $(GATE_TB)/dtq_lane_flat.v
GATE_LANE_BB := $(GATE_TB)/dtq_lane_box.v
GATE_CELLS_V := $(patsubst $(ASAP7_CELLS)/%,$(GATE_TB)/cells/%,$(ASAP7_COMB))
GATE_MODEL_C := $(filter-out dv/model/test_%.c,$(wildcard dv/model/*.c))
GATE_MODEL_O := $(patsubst dv/model/%.c,$(GATE_TB)/model/%.o,$(GATE_MODEL_C))
GATE_VLTSTD   = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

$(GATE_TB)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	mkdir -p $(GATE_TB)/model
	gcc -O2 -std=c11 -Idv/model -I$(GATE_VLTSTD) -c $< -o $@

$(GATE_TB)/cells/%.v: $(ASAP7_CELLS)/%.v
	mkdir -p $(GATE_TB)/cells
	sed -e '/^primitive/,/^endprimitive/d' -e '/^\s*specify/,/^\s*endspecify/d' $< > $@

$(GATE_LANE_BB): $(GATE_LANE_V)
	mkdir -p $(GATE_TB)
	awk '/^module dtq_lane\(/ { on = 1 } on && /^(module| *input| *output)/ { print } \
	  on && /^endmodule/ { print; exit }' $< > $@
	grep -q '^endmodule' $@

# Flatten one netlist: $(1) module, $(2) reading its netlist, $(3) final steps
GATE_FLAT_YS  = read_verilog -lib $(FAKERAM_V); \
                read_verilog $(GATE_CELLS_V) dv/gate/dtq_gate_seq_cells.v; \
                $(2); hierarchy -check -top $(1); proc; \
                attrmap -remove src -remove hdlname; setattr -mod -unset keep_hierarchy; \
                flatten -noscopeinfo; opt_clean -purge; $(3) \
                tee -o $(GATE_TB)/$(1)_flat_stat.txt stat; write_verilog -noattr $@

GATE_FLAT_RUN = TMPDIR=/tmp /usr/bin/time -v -o $(GATE_TB)/$(1)_flat.time \
                yosys -q -l $(GATE_TB)/$(1)_flat.log -p '$(call GATE_FLAT_YS,$(1),$(2),$(3))' \
                > /dev/null && grep -E 'Elapsed|Maximum resident' $(GATE_TB)/$(1)_flat.time

$(GATE_TB)/dtq_top_flat.v: $(GATE_TOP_V) $(GATE_LANE_BB) $(GATE_CELLS_V) \
                           dv/gate/dtq_gate_seq_cells.v $(FAKERAM_V)
	$(call GATE_FLAT_RUN,dtq_top,read_verilog $(GATE_TOP_V); read_verilog -lib $(GATE_LANE_BB),\
	  rename dtq_top dtq_top_netlist;)

$(GATE_TB)/dtq_lane_flat.v: $(GATE_LANE_V) $(GATE_CELLS_V) dv/gate/dtq_gate_seq_cells.v \
                            $(FAKERAM_V)
	$(call GATE_FLAT_RUN,dtq_lane,read_verilog $(GATE_LANE_V),)

# The model is split into many small C++ files, so that the compile can run
# in parallel without one huge translation unit, and it is compiled after
# verilator_bin has exited, to avoid holding both in memory. Peak memory and
# wall time of each step are kept in verilate.time and compile.time.
$(GATE_TB_BIN): $(GATE_FLAT_V) $(GATE_MODEL_O) dv/gate/dtq_gate_top.sv $(FAKERAM_V)
	rm -f $@
	/usr/bin/time -v -o $(GATE_TB)/verilate.time \
	  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ns/1ps --top-module dtq_tb_top -Irtl/common -Idv/tb -Idv/model \
	  +define+DTQ_TB_MODEL $(GATE_DEFINES) --verilate-jobs $(GATE_JOBS) \
	  --x-assign unique --x-initial unique \
	  --output-split $(GATE_SPLIT) --output-split-cfuncs $(GATE_SPLIT) \
	  --output-groups $(GATE_GROUPS) -CFLAGS -O1 --Mdir $(GATE_TB)/obj -o dtq_tb \
	  $(RTL_PKGS) dv/gate/dtq_gate_top.sv $(GATE_FLAT_V) $(FAKERAM_V) \
	  dv/tb/dtq_tb_if.sv dv/tb/dtq_tb_pkg.sv dv/tb/dtq_tb_top.sv $(abspath $(GATE_MODEL_O)) \
	  > $(GATE_TB)/verilate.log 2>&1 || (tail -40 $(GATE_TB)/verilate.log; exit 1)
	/usr/bin/time -v -o $(GATE_TB)/compile.time \
	  $(MAKE) -C $(GATE_TB)/obj -f Vdtq_tb_top.mk -j $(GATE_JOBS) \
	  > $(GATE_TB)/compile.log 2>&1 || (tail -40 $(GATE_TB)/compile.log; exit 1)
	grep -E 'Elapsed|Maximum resident' $(GATE_TB)/verilate.time $(GATE_TB)/compile.time

gate-smoke: $(GATE_TB_BIN)
	$(MAKE) -f dv/tb.mk tb-images
	/usr/bin/time -v -o $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).time \
	  timeout $(GATE_TIMEOUT) $(GATE_TB_BIN) +test=$(GATE_TEST) +seed=$(GATE_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) \
	  > $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log 2>&1 || \
	  (tail -20 $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log; exit 1)
	tail -5 $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log
	grep -E 'Elapsed|Maximum resident' $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).time
	grep -q '^PASS $(GATE_TEST)$$' $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log

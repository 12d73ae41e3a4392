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
.DELETE_ON_ERROR:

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
# Verilator's module inliner did not finish in 25 minutes on an earlier
# netlist of the top (311,628 cell instances), so Yosys first flattens the
# cell models into plain gates. The lane flattened in one Yosys run needed
# more than 8.6 GB, and one Verilator run of the whole model was estimated
# at about 11 GB, so both tools work on parts. The lane netlist keeps one
# module per RTL instance and is cut into those 24 modules, and the flat top
# netlist is cut in two. Each part is flattened in its own Yosys run. The
# combinational models are the platform's, with their UDPs and specify
# blocks removed, and the flip-flops come from dtq_gate_seq_cells.v, because
# the platform's own take data and clock through timing-check nets that
# Yosys and Verilator leave undriven. Logic that reaches no port or macro is
# removed.
GATE_TB      := $(GATE_DIR)/tb
GATE_TB_BIN  := $(GATE_TB)/obj/dtq_tb
GATE_PARTS   := $(GATE_TB)/parts
GATE_CELLS_V := $(patsubst $(ASAP7_CELLS)/%,$(GATE_TB)/cells/%,$(ASAP7_COMB))
GATE_MODEL_C := $(filter-out dv/model/test_%.c,$(wildcard dv/model/*.c))
GATE_MODEL_O := $(patsubst dv/model/%.c,$(GATE_TB)/model/%.o,$(GATE_MODEL_C))
GATE_VLTSTD   = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
GATE_TIME     = grep -E 'Elapsed|Maximum resident'

$(GATE_TB)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	mkdir -p $(GATE_TB)/model
	gcc -O2 -std=c11 -Idv/model -I$(GATE_VLTSTD) -c $< -o $@

$(GATE_TB)/cells/%.v: $(ASAP7_CELLS)/%.v
	mkdir -p $(GATE_TB)/cells
	sed -e '/^primitive/,/^endprimitive/d' -e '/^\s*specify/,/^\s*endspecify/d' $< > $@

# Port-only stub of the lane, for reading the top without it
$(GATE_TB)/dtq_lane_stub.v: $(GATE_LANE_V)
	mkdir -p $(GATE_TB)
	awk '/^module dtq_lane\(/ { on = 1; head = 1 } \
	  on && head { print; if ($$0 ~ /\);$$/) head = 0; next } \
	  on && /^ *(input|output) / { print } \
	  on && /^endmodule/ { print; exit }' $< > $@
	grep -q '^endmodule' $@

# The top netlist is one flat module, too large for one Verilator run, so the
# output unit is cut out of it: its flip-flops and macros with their whole
# input cones, stopping at other sequential cells, macros and the lane. No
# combinational path therefore enters the cut part from the rest. The cut
# ports are given plain names afterwards, because Verilator's library
# wrappers cannot carry escaped identifiers.
GATE_STOP    := DFFHQNx1_ASAP7_75t_R,DFFHQNx2_ASAP7_75t_R,DFFHQNx3_ASAP7_75t_R,DFFHQx4_ASAP7_75t_R,\
                DFFASRHQNx1_ASAP7_75t_R,fakeram7_256x256,fakeram7_256x32,fakeregfile_128x64,dtq_lane
GATE_CUT_YS   = read_verilog -lib $(FAKERAM_V) $(GATE_CELLS_V) dv/gate/dtq_gate_seq_cells.v \
                $(GATE_TB)/dtq_lane_stub.v; \
                read_verilog $(GATE_TOP_V); hierarchy -check -top dtq_top; \
                setattr -mod -unset keep_hierarchy; flatten; \
                select -set seed c:u_output.* %ci1; \
                select -set cone @seed %ci*:-$(subst $() ,,$(GATE_STOP)); \
                submod -name dtq_top_output @cone; rename dtq_top dtq_top_netlist; \
                tee -o $(GATE_TB)/dtq_top_cut_stat.txt stat; write_verilog -noattr $@.tmp

$(GATE_TB)/dtq_top_cut.v: $(GATE_TOP_V) $(GATE_TB)/dtq_lane_stub.v $(GATE_CELLS_V) \
                          dv/gate/dtq_gate_seq_cells.v $(FAKERAM_V)
	TMPDIR=/tmp /usr/bin/time -v -o $(@:.v=.time) \
	  yosys -q -l $(@:.v=.log) -p "$(GATE_CUT_YS)" > /dev/null
	perl -0n -e 'my ($$body) = /^(module dtq_top_output\(.*?^endmodule)/ms or die "no cut module\n";' \
	  -e 'my ($$count, %name) = (0);' \
	  -e '$$name{$$1} //= "cut_" . $$count++ while $$body =~ /^\s*(?:input|output)\s+(?:\[[^\]]*\]\s*)?(\\\S+)\s*;/mg;' \
	  -e 's{(\\\S+)(?=\s)}{$$name{$$1} // $$1}ge; print' $@.tmp > $@
	rm $@.tmp
	$(GATE_TIME) $(@:.v=.time)

# Netlist cut into one file per module, with a port-only stub of each: $(1)
# the netlist, $(2) the list to write. Lane modules are renamed after their
# instance path, so that the subtree under an instance is every part whose
# name starts with it.
GATE_SPLIT_RUN = perl -pe 's/\\dtq_\w+\$$dtq_lane\.(\S+)/"dtq_lane_" . ($$1 =~ s{[.\[\]]+}{_}gr =~ s{_$$}{}r)/ge' $(1) | \
                 awk -v dir=$(GATE_PARTS) -v list=$(2).tmp ' \
                   /^module / { name = $$2; sub(/\(.*/, "", name); on = 1; head = 1; \
                                file = dir "/" name ".v"; stub = dir "/" name ".stub.v"; print name > list } \
                   on { print > file } \
                   on && head { print > stub; if ($$0 ~ /\);$$/) head = 0; next } \
                   on && /^ *(input|output) / { print > stub } \
                   on && /^endmodule/ { print > stub; close(file); close(stub); on = 0 }'

$(GATE_PARTS)/lane.list: $(GATE_LANE_V)
	mkdir -p $(GATE_PARTS)
	rm -f $(GATE_PARTS)/dtq_lane*
	$(call GATE_SPLIT_RUN,$<,$@)
	grep -qx dtq_lane $@.tmp
	mv $@.tmp $@

$(GATE_PARTS)/top.list: $(GATE_TB)/dtq_top_cut.v
	mkdir -p $(GATE_PARTS)
	rm -f $(GATE_PARTS)/dtq_top*
	$(call GATE_SPLIT_RUN,$<,$@)
	grep -qx dtq_top_output $@.tmp
	mv $@.tmp $@

# Flatten one module: $(1) module, $(2) reading it and its neighbours' stubs,
# $(3) final steps, $(4) output
GATE_FLAT_YS  = read_verilog -lib $(FAKERAM_V); \
                read_verilog $(GATE_CELLS_V) dv/gate/dtq_gate_seq_cells.v; \
                $(2); hierarchy -check -top $(1); proc; \
                attrmap -remove src -remove hdlname; setattr -mod -unset keep_hierarchy; \
                flatten -noscopeinfo; opt_clean -purge; $(3) \
                tee -o $(4:.v=_stat.txt) stat; write_verilog -noattr $(4)

GATE_FLAT_RUN = TMPDIR=/tmp /usr/bin/time -v -o $(4:.v=.time) \
                yosys -q -l $(4:.v=.log) -p "$(call GATE_FLAT_YS,$(1),$(2),$(3),$(4))" > /dev/null

GATE_FLAT_DEPS := $(GATE_CELLS_V) dv/gate/dtq_gate_seq_cells.v $(FAKERAM_V)

# Flatten every part of a list, one Yosys run each. The summary holds each
# part's gate count, wall time and peak memory.
$(GATE_PARTS)/%.summary: $(GATE_PARTS)/%.list $(GATE_FLAT_DEPS)
	rm -f $@
	for part in $$(cat $<); do \
	  stubs="$$(ls $(GATE_PARTS)/*.stub.v | grep -v "/$$part.stub.v" | tr '\n' ' ')"; \
	  $(call GATE_FLAT_RUN,$$part,read_verilog -lib $$stubs; read_verilog $(GATE_PARTS)/$$part.v,,\
	    $(GATE_PARTS)/$${part}_flat.v); \
	  printf '%-40s %8s gates %9s %9s kB\n' $$part \
	    "$$(awk '/^ +[0-9]+ cells$$/ { print $$1; exit }' $(GATE_PARTS)/$${part}_flat_stat.txt)" \
	    "$$(awk '/Elapsed/ { print $$NF }' $(GATE_PARTS)/$${part}_flat.time)" \
	    "$$(awk '/Maximum resident/ { print $$NF }' $(GATE_PARTS)/$${part}_flat.time)" >> $@.tmp; \
	done
	mv $@.tmp $@
	cat $@

# The top's parts are flattened with the lane's stub in place
$(GATE_PARTS)/top.summary: $(GATE_PARTS)/lane.list

# Verilator is given the cut output unit and the five largest lane subtrees
# as separate libraries, made one at a time with --lib-create, so that no
# run holds the whole netlist (the largest, dtq_lane_u_trellis, took 2.8 GB).
# The main build reads each library's SystemVerilog wrapper in place of its
# module and links its archive. The wrappers make every library output
# depend on every input, so the main build reports false combinational
# loops through them (UNOPTFLAT) and settles them by iteration. The
# libraries share the testbench's context, so they start from the same
# random state. The C++ is compiled at -O0, because the test is short and
# -O0 took half the time of -O1 on the largest file tried.
GATE_LANE_LIBS ?= dtq_lane_u_rate_est dtq_lane_u_group_dec dtq_lane_u_trellis dtq_lane_u_dequant \
                  dtq_lane_u_cand_gen
GATE_TOP_LIBS  ?= dtq_top_output
GATE_LIBS      := $(GATE_TOP_LIBS) $(GATE_LANE_LIBS)
GATE_LIB_DIR   := $(GATE_TB)/lib
GATE_LIB_OK    := $(patsubst %,$(GATE_LIB_DIR)/%.done,$(GATE_LIBS))
GATE_VFLAGS    := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
                  --output-split $(GATE_SPLIT) --output-split-cfuncs $(GATE_SPLIT) -CFLAGS -O0

# Parts of one subtree: $(1) its root
GATE_SUBTREE  = $(GATE_PARTS)/$(1)_flat.v $(GATE_PARTS)/$(1)_*_flat.v

$(patsubst %,$(GATE_LIB_DIR)/%.done,$(GATE_LANE_LIBS)): $(GATE_PARTS)/lane.summary
$(patsubst %,$(GATE_LIB_DIR)/%.done,$(GATE_TOP_LIBS)): $(GATE_PARTS)/top.summary

$(GATE_LIB_DIR)/%.done:
	rm -rf $(GATE_LIB_DIR)/$* $@
	mkdir -p $(GATE_LIB_DIR)/$*
	/usr/bin/time -v -o $(GATE_LIB_DIR)/$*.verilate.time \
	  verilator --cc $(GATE_VFLAGS) --lib-create $* --top-module $* --Mdir $(GATE_LIB_DIR)/$* \
	  $$(ls $(call GATE_SUBTREE,$*) 2>/dev/null) $(FAKERAM_V) \
	  > $(GATE_LIB_DIR)/$*.verilate.log 2>&1 || (tail -40 $(GATE_LIB_DIR)/$*.verilate.log; exit 1)
	/usr/bin/time -v -o $(GATE_LIB_DIR)/$*.compile.time \
	  $(MAKE) -C $(GATE_LIB_DIR)/$* -f V$*.mk -j $(GATE_JOBS) \
	  > $(GATE_LIB_DIR)/$*.compile.log 2>&1 || (tail -40 $(GATE_LIB_DIR)/$*.compile.log; exit 1)
	$(GATE_TIME) $(GATE_LIB_DIR)/$*.verilate.time $(GATE_LIB_DIR)/$*.compile.time
	touch $@

# The other parts go into the main build
GATE_REST      = $$(ls $(GATE_PARTS)/*_flat.v | grep -v -E '/($(subst $() ,|,$(strip $(GATE_LIBS))))(_.*)?_flat\.v$$')

# The model is split into many small C++ files, so that the compile can run
# in parallel without one huge translation unit, and it is compiled after
# verilator_bin has exited, to avoid holding both in memory.
$(GATE_TB_BIN): $(GATE_LIB_OK) $(GATE_MODEL_O) dv/gate/dtq_gate_top.sv \
                $(FAKERAM_V)
	rm -f $@
	/usr/bin/time -v -o $(GATE_TB)/verilate.time \
	  verilator --cc --exe --main --timing --assert $(GATE_VFLAGS) \
	  --timescale 1ns/1ps --top-module dtq_tb_top -Irtl/common -Idv/tb -Idv/model \
	  +define+DTQ_TB_MODEL $(GATE_DEFINES) --verilate-jobs $(GATE_JOBS) \
	  --output-groups $(GATE_GROUPS) --Mdir $(GATE_TB)/obj -o dtq_tb \
	  $(RTL_PKGS) dv/gate/dtq_gate_top.sv $(GATE_REST) \
	  $(foreach lib,$(GATE_LIBS),$(GATE_LIB_DIR)/$(lib)/$(lib).sv) \
	  $(FAKERAM_V) dv/tb/dtq_tb_if.sv dv/tb/dtq_tb_pkg.sv dv/tb/dtq_tb_top.sv \
	  $(abspath $(GATE_MODEL_O)) \
	  $(foreach lib,$(GATE_LIBS),$(abspath $(GATE_LIB_DIR)/$(lib)/lib$(lib).a)) \
	  > $(GATE_TB)/verilate.log 2>&1 || (tail -40 $(GATE_TB)/verilate.log; exit 1)
	/usr/bin/time -v -o $(GATE_TB)/compile.time \
	  $(MAKE) -C $(GATE_TB)/obj -f Vdtq_tb_top.mk -j $(GATE_JOBS) \
	  > $(GATE_TB)/compile.log 2>&1 || (tail -40 $(GATE_TB)/compile.log; exit 1)
	$(GATE_TIME) $(GATE_TB)/verilate.time $(GATE_TB)/compile.time

gate-smoke: $(GATE_TB_BIN)
	$(MAKE) -f dv/tb.mk tb-images
	/usr/bin/time -v -o $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).time \
	  timeout $(GATE_TIMEOUT) $(GATE_TB_BIN) +test=$(GATE_TEST) +seed=$(GATE_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) \
	  > $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log 2>&1 || \
	  (tail -20 $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log; exit 1)
	tail -5 $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log
	$(GATE_TIME) $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).time
	grep -q '^PASS $(GATE_TEST)$$' $(GATE_TB)/$(GATE_TEST).$(GATE_SEED).log

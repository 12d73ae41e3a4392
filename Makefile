# =============================================================================
# Makefile : lint, test, elaboration, synthesis and layout
# =============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -eo pipefail -c
BUILD        ?= build
JOBS         ?= $(shell nproc)
TOP_F        := rtl/dtq_top.f
WAIVERS      := rtl/lint/dtq_waivers.vlt
FORMAT_FLAGS := rtl/lint/verible_format.flags
FORMAT_FILES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
VERILATOR    ?= verilator
YOSYS        ?= yosys

RTL_FILES    := $(shell grep -v '^+' $(TOP_F))

.PHONY: all ci lint lint-verilator lint-slang lint-format elab test test-unit test-top \
        test-model synth pnr pnr-corners pnr-report gate-synth gate-reset gate-reset-jobq \
        gate-smoke clean

all: ci
ci: lint test elab formal mutants coverage

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(TOP_F) --top-module dtq_top

# A file that the formatter would change fails, with the formatter's diff
lint-format:
	@status=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --flagfile=$(FORMAT_FLAGS) $$f | diff -u $$f - || status=1; \
	done; exit $$status

lint-slang:
	@mkdir -p $(BUILD)/lint
	$(YOSYS) -q -l $(BUILD)/lint/slang.log -p \
	  'read_slang -Irtl/common $(RTL_FILES) --top dtq_top; hierarchy -top dtq_top'

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -l $(BUILD)/elab/elab.log -s syn/elab.ys > /dev/null
	python3 syn/check_elab.py $(BUILD)/elab/elab.log

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: test-model test-unit test-top
	$(MAKE) -f dv/tb.mk TB_BUILD=$(BUILD)/tb QUALITY_BLOCKS=500 tb-quality

test-model:
	$(MAKE) -f dv/model/model.mk BUILD=$(BUILD)/model run

test-unit:
	$(MAKE) -f dv/unit/unit.mk BUILD=$(BUILD)/unit JOBS=$(JOBS) run

test-top:
	$(MAKE) -f dv/tb.mk TB_BUILD=$(BUILD)/tb tb-test

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
.PHONY: coverage
coverage:
	$(MAKE) -f dv/coverage/coverage.mk BUILD=$(BUILD) JOBS=$(JOBS) coverage

# -----------------------------------------------------------------------------
# Synthesis and layout (outside CI)
# -----------------------------------------------------------------------------
synth:
	$(MAKE) -C syn synth SYN_HOME=$(abspath $(BUILD))/syn

pnr:
	$(MAKE) -C syn pnr SYN_HOME=$(abspath $(BUILD))/syn

# The corner report of a finished layout again, from its final database
pnr-corners:
	$(MAKE) -C syn pnr-corners SYN_HOME=$(abspath $(BUILD))/syn

# Table of every layout under BUILD (a flow folder with a floorplan log)
PNR_HOMES ?= $(shell ls -d $(BUILD)/syn/*/logs/asap7/*/base/2_1_floorplan.log 2>/dev/null | \
               sed 's|/logs/asap7/.*||')
pnr-report:
	python3 syn/layout_report.py $(PNR_HOMES)

# Gate level: the reduced top's netlist from X in Icarus, and one top-level test
gate-synth gate-reset gate-reset-jobq gate-smoke:
	$(MAKE) -f dv/gate/gate.mk GATE_BUILD=$(BUILD)/gate SYN_HOME=$(BUILD)/syn $@

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Mutants (deliberate one-line faults on copies, table in dv/mutants)
# -----------------------------------------------------------------------------
.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)
	BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/run.sh | tee $(BUILD)/mutants.log
	@grep '^# equivalent ' dv/mutants/mutants.tsv | while read -r _ _ ident proof _; do \
	  eqy -f -j $(JOBS) -d $(BUILD)/mutants/eqy_$$ident $$proof > $(BUILD)/mutants/eqy_$$ident.log 2>&1; \
	  if grep -q 'DONE (PASS' $(BUILD)/mutants/eqy_$$ident.log; then echo PASS; else echo FAIL; fi \
	    > $(BUILD)/mutants/eqy_$$ident.status; \
	  echo "mutants: $$ident equivalence proof $$(cat $(BUILD)/mutants/eqy_$$ident.status)"; \
	done
	python3 dv/mutants/verdict.py $(BUILD)/mutants/results.tsv dv/mutants/mutants.tsv $(BUILD)/mutants

formal:
	$(MAKE) -f dv/formal/formal.mk BUILD=$(BUILD)/formal -j4 run

# -----------------------------------------------------------------------------
# Quality target on the RTL, 10,000 blocks (outside CI)
# -----------------------------------------------------------------------------
.PHONY: quality
quality:
	$(MAKE) -f dv/tb.mk TB_BUILD=$(BUILD)/tb QUALITY_BLOCKS=10000 tb-quality

# =============================================================================
# coverage.mk : line, branch and cover-point coverage run
# =============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -eo pipefail -c
BUILD        ?= build
JOBS         ?= 2
COV_BUILD    := $(BUILD)/coverage
COV_DAT      := $(COV_BUILD)/dat
COV_TIMEOUT  ?= 900
# The coverage set-up of the top testbench is one function of about 30,000
# calls, which the C++ compiler did not finish in an hour, so large functions
# are split
COV_VFLAGS   := --coverage-line --coverage-user --output-split-cfuncs 2000
COV_COVER_SV := dv/tb/dtq_tb_cover.sv
COV_TB_BIN   := $(COV_BUILD)/tb/obj/dtq_tb
COV_TB_LIST  := dv/tests.list
COV_UNITS    := $(basename $(notdir $(sort $(wildcard dv/unit/*/*.f))))
COV_UNIT_BIN := $(foreach unit,$(COV_UNITS),$(COV_BUILD)/unit/$(unit)/V$(unit))
# Unit builds in parallel, COV_UNIT_JOBS compile jobs each
COV_UNIT_PAR ?= 4

.PHONY: coverage cov-build-top cov-build-unit cov-run-top cov-run-unit cov-report

# The unit and top-level halves run side by side, and a failure in one still
# lets the other finish so that the report lists every missing file.
coverage:
	@mkdir -p $(COV_BUILD); rm -rf $(COV_DAT); mkdir -p $(COV_DAT); start=$$(date +%s); \
	status=0; \
	$(MAKE) -k -j2 --output-sync=target -f dv/coverage/coverage.mk BUILD=$(BUILD) JOBS=$(JOBS) \
	  cov-run-unit cov-run-top || status=1; \
	$(MAKE) -f dv/coverage/coverage.mk BUILD=$(BUILD) JOBS=$(JOBS) cov-report || status=1; \
	echo "coverage: wall time $$(( $$(date +%s) - start )) s at JOBS=$(JOBS)"; \
	[ $$status -eq 0 ]

# -----------------------------------------------------------------------------
# Top-level testbench, one build with the cover module bound in
# -----------------------------------------------------------------------------
# dv/tb.mk does not know the cover module, so a newer one forces the rebuild
cov-build-top:
	@if [ -f $(COV_TB_BIN) ] && [ $(COV_COVER_SV) -nt $(COV_TB_BIN) ]; then rm -f $(COV_TB_BIN); fi
	$(MAKE) -f dv/tb.mk TB_BUILD=$(COV_BUILD)/tb TB_JOBS=$(JOBS) \
	  TB_EXTRA_VFLAGS="$(COV_VFLAGS) $(COV_COVER_SV)" tb-build

# Every test line of the list runs, known issues included, each writing its
# own coverage file. A known issue that fails is reported and does not fail the
# run. The combined rate lines are left to tb-test.
COV_TB_RUNS = awk '$$1 !~ /^\#/ && $$1 != "combined" && NF >= 2 { print $$1, $$2 }' $(COV_TB_LIST)

cov-run-top: cov-build-top
	@mkdir -p $(COV_BUILD)/logs $(COV_DAT); rm -f $(COV_BUILD)/logs/*.rc; \
	$(COV_TB_RUNS) | \
	  xargs -P $(JOBS) -L 1 sh -c 'start=$$(date +%s); \
	    timeout $(COV_TIMEOUT) $(COV_TB_BIN) +test=$$0 +seed=$$1 \
	    +verilator+rand+reset+2 +verilator+seed+$$1 +verilator+coverage+file+$(COV_DAT)/top.$$0.$$1.dat \
	    > $(COV_BUILD)/logs/$$0.$$1.log 2>&1; echo $$? > $(COV_BUILD)/logs/$$0.$$1.rc; \
	    echo $$(( $$(date +%s) - start )) > $(COV_BUILD)/logs/$$0.$$1.time'; \
	pass=0; fail=0; known=0; \
	while read -r name seed flag; do \
	  case "$$name" in ''|\#*|combined) continue ;; esac; \
	  log=$(COV_BUILD)/logs/$$name.$$seed.log; \
	  rc=$$(cat $(COV_BUILD)/logs/$$name.$$seed.rc 2>/dev/null || echo none); \
	  if [ "$$rc" = 0 ] && grep -q "^PASS $$name\$$" $$log; then \
	    pass=$$((pass + 1)); echo "coverage: PASS $$name $$seed ($$(cat $(COV_BUILD)/logs/$$name.$$seed.time) s)"; \
	  elif [ "$$flag" = known ]; then \
	    known=$$((known + 1)); echo "coverage: KNOWN-ISSUE $$name $$seed (exit $$rc, log $$log)"; \
	  else \
	    fail=$$((fail + 1)); echo "coverage: FAIL $$name $$seed (exit $$rc, log $$log)"; \
	  fi; \
	done < $(COV_TB_LIST); \
	echo "coverage: top-level tests $$pass passed, $$fail failed, $$known known issues failing"; \
	[ $$fail -eq 0 ]

# -----------------------------------------------------------------------------
# Unit testbenches, built by dv/unit/unit.mk and run here for their own files
# -----------------------------------------------------------------------------
# A failed build keeps its old binary, so every binary that is still out of
# date afterwards is removed rather than run. GCC 12 crashes at -Os on the
# coverage build of the lane testbench, so its fast files are built at -O1.
COV_UNIT_JOBS ?= 2
COV_UNIT_MAKE = $(MAKE) -f dv/unit/unit.mk BUILD=$(COV_BUILD)/unit JOBS=$(COV_UNIT_JOBS) \
                UNIT_EXTRA_VFLAGS="$(COV_VFLAGS) -MAKEFLAGS OPT_FAST=-O1"

cov-build-unit:
	@$(COV_UNIT_MAKE) -s -k -j$(COV_UNIT_PAR) $(COV_UNIT_BIN) || true; \
	for bin in $(COV_UNIT_BIN); do $(COV_UNIT_MAKE) -s -q $$bin || rm -f $$bin; done

# A unit whose build failed has no binary and is reported as a failure here
cov-run-unit: cov-build-unit
	@mkdir -p $(COV_DAT); \
	printf '%s\n' $(COV_UNITS) | xargs -P $(JOBS) -I{} sh -c 'bin=$(COV_BUILD)/unit/{}/V{}; \
	  if [ -x $$bin ]; then timeout $(COV_TIMEOUT) $$bin +verilator+rand+reset+2 +verilator+seed+1 \
	    +verilator+coverage+file+$(COV_DAT)/unit.{}.dat > $(COV_BUILD)/unit/{}/run.log 2>&1; \
	    echo $$? > $(COV_BUILD)/unit/{}/run.rc; else echo build > $(COV_BUILD)/unit/{}/run.rc; fi'; \
	pass=0; fail=0; \
	for unit in $(COV_UNITS); do \
	  log=$(COV_BUILD)/unit/$$unit/run.log; rc=$$(cat $(COV_BUILD)/unit/$$unit/run.rc); \
	  closing=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log 2>/dev/null | tail -1 || true); \
	  if [ "$$rc" = 0 ] && [[ "$$closing" =~ ^[0-9]+\ passed,\ 0\ failed ]]; then \
	    pass=$$((pass + 1)); echo "coverage: PASS $$unit $$closing"; \
	  elif [ "$$rc" = build ]; then \
	    fail=$$((fail + 1)); echo "coverage: FAIL $$unit (build, log $(COV_BUILD)/unit/$$unit/build.log)"; \
	  else \
	    fail=$$((fail + 1)); echo "coverage: FAIL $$unit exit $$rc, $${closing:-no closing line}"; \
	  fi; \
	done; \
	echo "coverage: unit testbenches $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
# The report fails on a missing coverage file, so the expected names are passed
cov-report:
	@expected="$(addprefix unit.,$(addsuffix .dat,$(COV_UNITS)))"; \
	expected="$$expected $$($(COV_TB_RUNS) | awk '{ printf "top.%s.%s.dat ", $$1, $$2 }')"; \
	found=$$(ls $(COV_DAT)/*.dat 2>/dev/null || true); \
	if [ -n "$$found" ]; then verilator_coverage --write $(COV_BUILD)/merged.dat $$found; \
	  rm -rf $(COV_BUILD)/annotate; \
	  verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/merged.dat \
	    > /dev/null; \
	else rm -f $(COV_BUILD)/merged.dat; fi; \
	python3 dv/coverage/cov_report.py --merged $(COV_BUILD)/merged.dat \
	  --exclusions dv/coverage/exclusions --cover-file $(COV_COVER_SV) \
	  --dat-dir $(COV_DAT) --expect $$expected | tee $(COV_BUILD)/report.txt

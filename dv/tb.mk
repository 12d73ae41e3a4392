# =============================================================================
# tb.mk : build and run the top-level testbench
# =============================================================================

TB_BUILD    ?= build/tb
TB_BIN      := $(TB_BUILD)/obj/dtq_tb
TB_LIST     ?= dv/tests.list
TB_TIMEOUT  ?= 300
TB_JOBS     ?= $(shell nproc)
TB_CASES    := dv/tests/cases/table_image_b10.hex dv/tests/cases/table_image_b8.hex \
               dv/tests/cases/table_image_b10_lists.hex dv/tests/cases/table_image_b10_joint.hex \
               dv/tests/cases/table_image_b10_joint_p6.hex dv/tests/cases/table_image_b8_joint.hex
TB_SV       := dv/tb/dtq_tb_if.sv dv/tb/dtq_tb_pkg.sv dv/tb/dtq_tb_top.sv dv/tb/dtq_tb_joint.svh
TB_MODEL_C  := $(filter-out dv/model/test_%.c,$(wildcard dv/model/*.c))
TB_MODEL_O  := $(patsubst dv/model/%.c,$(TB_BUILD)/model/%.o,$(TB_MODEL_C))
TB_VLTSTD   := $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
TB_RTL      := $(shell grep -v '^+' rtl/dtq_top.f)

TB_VFLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --timescale 1ns/1ps --top-module dtq_tb_top -f rtl/dtq_top.f -Idv/tb -Idv/model \
               +define+DTQ_TB_MODEL -j $(TB_JOBS) \
               --x-assign unique --x-initial unique \
               -CFLAGS -O1 --Mdir $(TB_BUILD)/obj -o dtq_tb $(TB_EXTRA_VFLAGS)
# Extra Verilator flags and sources, such as the coverage build's
TB_EXTRA_VFLAGS ?=

.PHONY: tb-images tb-build tb-run tb-test tb-quality

# Table images written by the generator
dv/tests/cases/table_image_b10.hex: dv/gen_table_image.py
	python3 dv/gen_table_image.py -o $@ --bit-depth 10

dv/tests/cases/table_image_b8.hex: dv/gen_table_image.py
	python3 dv/gen_table_image.py -o $@ --bit-depth 8 --rate-variant 1

dv/tests/cases/table_image_b10_lists.hex: dv/gen_table_image.py
	python3 dv/gen_table_image.py -o $@ --bit-depth 10 --set-id 2 --scaling-lists

dv/tests/cases/table_image_b10_joint.hex: dv/gen_table_image.py
	python3 dv/gen_table_image.py -o $@ --bit-depth 10 --set-id 3 --joint --cbcr-offset -2

dv/tests/cases/table_image_b10_joint_p6.hex: dv/gen_table_image.py
	python3 dv/gen_table_image.py -o $@ --bit-depth 10 --set-id 4 --joint --cbcr-offset 6

dv/tests/cases/table_image_b8_joint.hex: dv/gen_table_image.py
	python3 dv/gen_table_image.py -o $@ --bit-depth 8 --set-id 5 --joint --cbcr-offset 3 \
	  --rate-variant 1

tb-images: $(TB_CASES)

# The model is C, so it is compiled by the C compiler and linked as objects
$(TB_BUILD)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	mkdir -p $(TB_BUILD)/model
	gcc -O2 -std=c11 -Idv/model -I$(TB_VLTSTD) -c $< -o $@

# Verilator relinks only when its own sources change, so a new model object
# needs the old binary removed first
$(TB_BIN): $(TB_SV) $(TB_MODEL_O) $(TB_RTL) rtl/dtq_top.f
	mkdir -p $(TB_BUILD)
	rm -f $(TB_BIN)
	verilator $(TB_VFLAGS) $(filter %.sv,$(TB_SV)) $(abspath $(TB_MODEL_O)) > $(TB_BUILD)/build.log 2>&1 || \
	  (tail -40 $(TB_BUILD)/build.log; exit 1)

tb-build: $(TB_BIN) $(TB_CASES)

# Every run starts from random initial state, drawn from the test's seed
TB_RANDOM    = +verilator+rand+reset+2 +verilator+seed+$(1)

# One test: make -f dv/tb.mk tb-run TEST=smoke SEED=1
tb-run: tb-build
	$(TB_BIN) +test=$(TEST) +seed=$(or $(SEED),1) $(call TB_RANDOM,$(or $(SEED),1)) | \
	  tee $(TB_BUILD)/$(TEST).run.log
	grep -q "^PASS $(TEST)$$" $(TB_BUILD)/$(TEST).run.log

# Combined rate of one test over its seeds, from each log's MEASURE line
define TB_COMBINE
$$1 == test && NF >= 2 {
  seeds++; found = 0; c = 0; y = 0; file = logs "/" test "." $$2 ".log"
  while ((getline line < file) > 0) {
    n = split(line, f, /[ ,;:]+/)
    if (f[1] != "MEASURE" || f[2] != test || f[3] != "seed" || f[4] != $$2) continue
    for (i = 5; i < n; i++) {
      if (f[i] == "coefficients") c = f[i + 1]
      if (f[i] == "cycles") y = f[i + 1]
      if (f[i] == "batch") { b = f[i + 1]; r = f[i + 3] + 0 }
    }
    found = 1
  }
  close(file)
  if (!found || y <= 0) { missing++; next }
  coefs += c; cycles += y
  if (slow_seed == "" || c / y < slow_rate) { slow_seed = $$2; slow_rate = c / y }
  if (batch_seed == "" || r < batch_rate) { batch_seed = $$2; batch = b; batch_rate = r }
}
END {
  if (seeds == 0 || missing > 0) {
    printf "MEASURE: %s combined: %d of %d seeds measured, no figure\n", test, seeds - missing, seeds
    print "RESULT incomplete"; exit
  }
  printf "MEASURE: %s combined over %d seeds, batches two to five: coefficients %d, ", test, seeds, coefs
  printf "cycles %d, rate %.3f (target %s); slowest seed %s at %.3f; ", cycles, coefs / cycles, target, slow_seed, slow_rate
  printf "slowest batch %s of seed %s at %.3f\n", batch, batch_seed, batch_rate
  print (coefs / cycles >= target + 0) ? "RESULT pass" : "RESULT below"
}
endef
export TB_COMBINE

# Every test of the list, TB_JOBS at a time; a test passes only on its PASS line
# and exit status 0. A line whose third field is "known" is a known issue: it
# runs, its result is printed, and its failure does not fail the run. A line
# "combined <test> <target> [known]" adds the batches two to five of every
# seed of that test and holds the combined rate to the target.
tb-test: tb-build
	@mkdir -p $(TB_BUILD)/logs; rm -f $(TB_BUILD)/logs/*.rc $(TB_BUILD)/logs/*.time; \
	begin=$$(date +%s); \
	awk '$$1 !~ /^#/ && $$1 != "combined" && NF >= 2 { print $$1, $$2 }' $(TB_LIST) | \
	  xargs -P $(TB_JOBS) -L 1 sh -c 'start=$$(date +%s); \
	    timeout $(TB_TIMEOUT) $(TB_BIN) +test=$$0 +seed=$$1 $(call TB_RANDOM,$$1) \
	    > $(TB_BUILD)/logs/$$0.$$1.log 2>&1; echo $$? > $(TB_BUILD)/logs/$$0.$$1.rc; \
	    echo $$(( $$(date +%s) - start )) > $(TB_BUILD)/logs/$$0.$$1.time'; \
	pass=0; fail=0; known=0; \
	while read -r name seed flag; do \
	  case "$$name" in ''|\#*|combined) continue ;; esac; \
	  log=$(TB_BUILD)/logs/$$name.$$seed.log; \
	  rc=$$(cat $(TB_BUILD)/logs/$$name.$$seed.rc 2>/dev/null || echo none); \
	  took="$$(cat $(TB_BUILD)/logs/$$name.$$seed.time 2>/dev/null || echo ?) s"; \
	  grep -h "^MEASURE" $$log 2>/dev/null; \
	  if [ "$$rc" = 0 ] && grep -q "^PASS $$name\$$" $$log; then \
	    pass=$$((pass + 1)); echo "PASS $$name $$seed ($$took)"; \
	    [ "$$flag" != known ] || echo "NOTE $$name is listed as a known issue and now passes"; \
	  elif [ "$$flag" = known ]; then \
	    known=$$((known + 1)); echo "KNOWN-ISSUE $$name $$seed ($$took, exit $$rc, log $$log)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$name $$seed ($$took, exit $$rc, log $$log)"; \
	  fi; \
	done < $(TB_LIST); \
	while read -r kind name target flag; do \
	  [ "$$kind" = combined ] || continue; \
	  result=$$(awk -v test=$$name -v target=$$target -v logs=$(TB_BUILD)/logs \
	    "$$TB_COMBINE" $(TB_LIST)); \
	  echo "$$result" | grep -v "^RESULT"; \
	  case "$$result" in \
	    *"RESULT pass"*) pass=$$((pass + 1)); echo "PASS $$name combined"; \
	      [ "$$flag" != known ] || echo "NOTE $$name combined is listed as a known issue and now passes" ;; \
	    *"RESULT below"*) if [ "$$flag" = known ]; then known=$$((known + 1)); \
	      echo "KNOWN-ISSUE $$name combined (below $$target)"; \
	      else fail=$$((fail + 1)); echo "FAIL $$name combined (below $$target)"; fi ;; \
	    *) fail=$$((fail + 1)); echo "FAIL $$name combined (not every seed measured)" ;; \
	  esac; \
	done < $(TB_LIST); \
	echo "wall time $$(( $$(date +%s) - begin )) s"; \
	echo "known issues still failing: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Quality target on the RTL: QUALITY_BLOCKS seeded random blocks through
# dtq_top, dumped and compared with the double-precision trellis. Both steps
# run, and the target fails if either fails.
QUALITY_BLOCKS  ?= 10000
QUALITY_SEED    ?= 1
QUALITY_MIN     ?= 0.99
QUALITY_JOBS    ?= 4
QUALITY_TIMEOUT ?= 14400
QUALITY_DIR     := $(TB_BUILD)/quality
QUALITY_RUN     := $(QUALITY_DIR)/quality_$(QUALITY_BLOCKS)

tb-quality: tb-build
	@mkdir -p $(QUALITY_DIR); rm -f $(QUALITY_RUN).dump; sim=0; check=0; \
	start=$$(date +%s); \
	timeout $(QUALITY_TIMEOUT) $(TB_BIN) +test=quality +seed=$(QUALITY_SEED) \
	  +blocks=$(QUALITY_BLOCKS) +quality_out=$(QUALITY_RUN).dump $(call TB_RANDOM,$(QUALITY_SEED)) \
	  > $(QUALITY_RUN).log 2>&1 || sim=$$?; \
	grep -q "^PASS quality$$" $(QUALITY_RUN).log || [ $$sim -ne 0 ] || sim=1; \
	grep -h "^SCOREBOARD\|^RESULT\|^NOTE: quality" $(QUALITY_RUN).log || true; \
	echo "quality: testbench run of $(QUALITY_BLOCKS) blocks took $$(( $$(date +%s) - start )) s, exit $$sim, log $(QUALITY_RUN).log"; \
	start=$$(date +%s); \
	python3 dv/model/dtq_quality.py $(QUALITY_RUN).dump --min-pass $(QUALITY_MIN) \
	  --jobs $(QUALITY_JOBS) --label rtl || check=$$?; \
	echo "quality: comparison took $$(( $$(date +%s) - start )) s, exit $$check"; \
	[ $$sim -eq 0 ] && [ $$check -eq 0 ]

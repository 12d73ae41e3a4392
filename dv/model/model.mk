# =============================================================================
# model.mk : build and run the reference model's own checks
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD       ?= build/model
CC          ?= gcc
CFLAGS      := -O2 -Wall -Wextra -std=c11
MODEL_SRC   := $(filter-out dv/model/dtq_model_dpi.c dv/model/test_model.c,$(wildcard dv/model/*.c))

.PHONY: run
run: $(BUILD)/test_model
	$(BUILD)/test_model | tee $(BUILD)/test_model.log
	grep -qE '^[0-9]+ passed, 0 failed' $(BUILD)/test_model.log

$(BUILD)/test_model: dv/model/test_model.c $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -o $@ dv/model/test_model.c $(MODEL_SRC) -lm

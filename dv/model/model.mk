# =============================================================================
# model.mk : build and run the reference model's own checks
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD       ?= build/model
CC          ?= gcc
CFLAGS      := -O2 -Wall -Wextra -std=c11
MODEL_SRC   := $(filter-out dv/model/dtq_model_dpi.c dv/model/test_model.c,$(wildcard dv/model/*.c))
IMAGE       ?= dv/tests/cases/table_image_b10.hex

.PHONY: run quality
run: $(BUILD)/test_model
	$(BUILD)/test_model | tee $(BUILD)/test_model.log
	grep -qE '^[0-9]+ passed, 0 failed' $(BUILD)/test_model.log

$(BUILD)/test_model: dv/model/test_model.c $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -o $@ dv/model/test_model.c $(MODEL_SRC) -lm

# Double-precision comparison of RDOQ and DQ over 1,000 blocks of 32x32
quality: $(BUILD)/libdtq_model.so
	python3 dv/model/dtq_float_trellis.py --image $(IMAGE) --lib $< \
	    --batches 20 --blocks 50 --log2 5 --show 40 | tee $(BUILD)/quality.log

$(BUILD)/libdtq_model.so: $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -shared -fPIC -o $@ $(MODEL_SRC) -lm

# =============================================================================
# model.mk : build and run the reference model's own checks
# =============================================================================

SHELL          := /bin/bash
.SHELLFLAGS    := -eo pipefail -c
BUILD          ?= build/model
CC             ?= gcc
CFLAGS         := -O2 -Wall -Wextra -std=c11
MODEL_SRC      := $(filter-out dv/model/dtq_model_dpi.c dv/model/test_%.c,$(wildcard dv/model/*.c))
IMAGES         := dv/tests/cases/table_image_b10.hex dv/tests/cases/table_image_b8.hex \
                  dv/tests/cases/table_image_b10_lists.hex
JOINT_IMAGES   := dv/tests/cases/table_image_b10_joint.hex dv/tests/cases/table_image_b10_joint_p6.hex \
                  dv/tests/cases/table_image_b8_joint.hex
QUALITY_BLOCKS ?= 400
QUALITY_JOINT  ?= 120
QUALITY_SEED   ?= 1
QUALITY_JOBS   ?= 4

.PHONY: run quality
run: $(BUILD)/test_model
	$(BUILD)/test_model $(IMAGES) $(JOINT_IMAGES) | tee $(BUILD)/test_model.log
	grep -qE '^[0-9]+ passed, 0 failed' $(BUILD)/test_model.log

$(BUILD)/test_model: dv/model/test_model.c $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -o $@ dv/model/test_model.c $(MODEL_SRC) -lm

# Trellis self-check on every image, then the quality script on a dump of the
# model's own levels (the model-only figure, joint blocks reported apart)
quality: $(BUILD)/libdtq_model.so
	for image in $(IMAGES) $(JOINT_IMAGES); do \
	  python3 dv/model/dtq_float_trellis.py $$image --blocks 200 || exit 1; \
	done | tee $(BUILD)/trellis_check.log
	python3 dv/model/dtq_model_dump.py --lib $< --blocks $(QUALITY_BLOCKS) --seed $(QUALITY_SEED) \
	    --joint-blocks $(QUALITY_JOINT) -o $(BUILD)/quality_model.dump
	python3 dv/model/dtq_quality.py $(BUILD)/quality_model.dump --jobs $(QUALITY_JOBS) \
	    --label model-only --require-metric | tee $(BUILD)/quality_model.log

$(BUILD)/libdtq_model.so: $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -shared -fPIC -o $@ $(MODEL_SRC) -lm

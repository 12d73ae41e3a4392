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
JOINT_BLOCKS   ?= 1200
JOINT_SEED     ?= 1
JOINT_JOBS     ?= 2

.PHONY: run quality joint-share
run: $(BUILD)/test_model joint-share
	$(BUILD)/test_model $(IMAGES) $(JOINT_IMAGES) | tee $(BUILD)/test_model.log
	grep -qE '^[0-9]+ passed, 0 failed' $(BUILD)/test_model.log

# Joint blocks of the model against the double-precision trellis, every mode,
# sign, method and transform skip over the QP range. The share is printed with
# every miss and has no minimum; a missing or unparsed summary fails.
joint-share: $(BUILD)/libdtq_model.so
	rm -f $(BUILD)/joint_share.dump $(BUILD)/joint_share.log
	python3 dv/model/dtq_model_dump.py --lib $< --blocks 0 --joint-blocks $(JOINT_BLOCKS) \
	    --seed $(JOINT_SEED) -o $(BUILD)/joint_share.dump
	python3 dv/model/dtq_quality.py $(BUILD)/joint_share.dump --jobs $(JOINT_JOBS) \
	    --label model-only --joint-share --require-metric | tee $(BUILD)/joint_share.log
	grep -qE '^joint share \(model-only\): [0-9]+ of $(JOINT_BLOCKS) joint blocks within .* [0-9]+ misses$$' \
	    $(BUILD)/joint_share.log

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

# Quality runs of the reference model at full size

QUALITY_DIR := $(BUILD)/quality
QUALITY_JOBS ?= 3
QUALITY_FLAGS ?=

.PHONY: quality-model

# The model at 1920 x 1200 with D = 128, every scene aligned and misaligned.
# A missed target fails the target, after the table is printed.
quality-model:
	@mkdir -p $(QUALITY_DIR)
	python3 dv/quality/quality_run.py $(QUALITY_DIR)/model --jobs $(QUALITY_JOBS) $(QUALITY_FLAGS)

# The strip runner gives the words of the whole-frame model
TESTS += quality-strips
quality-strips: export PYTHONDONTWRITEBYTECODE = 1
quality-strips:
	python3 dv/quality/test_strips.py

# Quality runs: the reference model at full size and the RTL at 320 x 64

QUALITY_DIR := $(BUILD)/quality
QUALITY_JOBS ?= $(NPROC)
QUALITY_FLAGS ?=

# Build of the quality cases: width, height and disparities
TB_SIZE_quality := 320 64 64
TB_SIZES += quality
TEST_BUILDS += $(call tb_sim,quality)

# Cases
QUALITY_SCENES := plane slanted steps
TB_CASES_quality := $(foreach scene,$(QUALITY_SCENES),quality_$(scene)_future \
  quality_$(scene)_misaligned_future)
QUALITY_REFINE_small := refine_run_overflow_future refine_off_budget refine_backpressure_future
QUALITY_REFINE_odd := refine_odd_height_future
TB_CASES_small += $(QUALITY_REFINE_small)
TB_CASES_odd += $(QUALITY_REFINE_odd)

$(foreach name,$(TB_CASES_quality),$(eval $(call tb_test,tb_$(name),$(TB_MAKE_CASE),$(name),quality,yes)))
$(foreach size,small odd,$(foreach name,$(QUALITY_REFINE_$(size)), \
  $(eval $(call tb_test,tb_$(name),$(TB_MAKE_CASE),$(name),$(size),yes))))

.PHONY: quality-model quality-rtl

# The model at 1920 x 1200 with D = 128, every scene aligned and misaligned.
# A missed target fails the target, after the table is printed.
quality-model:
	@mkdir -p $(QUALITY_DIR)
	python3 dv/quality/quality_run.py $(QUALITY_DIR)/model --jobs $(QUALITY_JOBS) $(QUALITY_FLAGS)

# The RTL at 320 x 64 with D = 64, scored from the observed words. The cases
# run on, whatever their own checks say, and the scoring fails a case that
# did not finish or differs from the model.
quality-rtl:
	-$(MAKE) --no-print-directory -k $(TB_CASES_quality:%=tb_%)
	python3 dv/quality/score_cases.py $(TB_CASES_quality:%=$(BUILD)/tb_%/case)

# The strip runner gives the words of the whole-frame model
TESTS += quality-strips
quality-strips: export PYTHONDONTWRITEBYTECODE = 1
quality-strips:
	python3 dv/quality/test_strips.py

# The vertical-vote cases change words against the horizontal vote, and the
# run-budget cases overflow on some rows only
TESTS += quality-vote-cases
quality-vote-cases: export PYTHONDONTWRITEBYTECODE = 1
quality-vote-cases:
	python3 dv/quality/test_vote_cases.py

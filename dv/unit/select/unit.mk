# gsn_select and gsn_lrc unit tests, run from the repository root
# Every size runs the model's eighteen frames in Verilator, and two sizes run
# them again in the four-state simulator, the larger one on the macro models.

SELECT_DIR := dv/unit/select
SELECT_BUILD := $(BUILD)/select
SELECT_MODEL := $(SELECT_DIR)/select_model.py
SELECT_PYTHON ?= python3

SELECT_FILES := rtl/gsn_defs.vh rtl/gsn_select.v rtl/gsn_select_merge.v rtl/gsn_lrc.v \
  rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v rtl/gsn_ram_1r1w.v dv/checkers/gsn_select_checker.sv \
  dv/checkers/gsn_lrc_checker.sv dv/checkers/gsn_slot_checker.sv dv/checkers/gsn_ram_sp_checker.sv \
  dv/checkers/gsn_ram_1r1w_checker.sv dv/checkers/gsn_binds.sv $(SELECT_DIR)/gsn_select_tb.sv
SELECT_SOURCES := +incdir+rtl $(filter-out %.vh,$(SELECT_FILES))

# Size: width, height, disparities, model seed and whether the RAMs use macros
SELECT_SIZES := w40_d16 w40_d64 w12_d8 w640_d32 w320_d128
SELECT_w40_d16 := 40 8 16 11 0
SELECT_w40_d64 := 40 9 64 12 0
SELECT_w12_d8 := 12 8 8 13 0
SELECT_w640_d32 := 640 8 32 14 0
SELECT_w320_d128 := 320 8 128 15 1
SELECT_FOUR_STATE := w40_d64 w320_d128

select_word = $(word $(2),$(SELECT_$(1)))
select_params = -GIMG_WIDTH=$(call select_word,$(1),1) -GIMG_HEIGHT=$(call select_word,$(1),2) \
  -GNUM_DISP=$(call select_word,$(1),3) \
  $(if $(filter 1,$(call select_word,$(1),5)),-DGSN_MACROS $(MACRO_MODELS))

# $(call select_model,SIZE,FOLDER) writes the stimulus and expected results
select_model = mkdir -p $(2) && $(SELECT_PYTHON) $(SELECT_MODEL) \
  --width $(call select_word,$(1),1) --height $(call select_word,$(1),2) \
  --disp $(call select_word,$(1),3) --seed $(call select_word,$(1),4) --run-seed $(SEED) \
  --out $(2)

define SELECT_SIZE
$(SELECT_BUILD)/$(1)/sim: $(SELECT_FILES) $(MACRO_MODELS)
	@mkdir -p $(SELECT_BUILD)/$(1)
	$(call verilator_build,select/$(1),gsn_select_tb,$(call select_params,$(1)) $(SELECT_SOURCES)) \
	  > $(SELECT_BUILD)/$(1)/build.log 2>&1 || { tail -n 30 $(SELECT_BUILD)/$(1)/build.log; exit 1; }

.PHONY: select_$(1)
select_$(1): $(SELECT_BUILD)/$(1)/sim
	$(call select_model,$(1),$(SELECT_BUILD)/$(1)/data)
	$(call verilator_run,select/$(1),+data=$(SELECT_BUILD)/$(1)/data)
	@$(call expect_line,$(SELECT_BUILD)/$(1)/run.log,PASS)

TESTS += select_$(1)
TEST_BUILDS += $(SELECT_BUILD)/$(1)/sim
endef

define SELECT_FOUR_STATE_SIZE
.PHONY: select_$(1)_4state
select_$(1)_4state: $(SELECT_FILES)
	$(call select_model,$(1),$(SELECT_BUILD)/$(1)_4state/data)
	$(call sim_run,select/$(1)_4state,gsn_select_tb,$(call select_params,$(1)) $(SELECT_SOURCES), \
	  +data=$(SELECT_BUILD)/$(1)_4state/data)
	@$(call expect_line,$(SELECT_BUILD)/$(1)_4state/run.log,PASS)

TESTS += select_$(1)_4state
endef

$(foreach size,$(SELECT_SIZES),$(eval $(call SELECT_SIZE,$(size))))
$(foreach size,$(SELECT_FOUR_STATE),$(eval $(call SELECT_FOUR_STATE_SIZE,$(size))))

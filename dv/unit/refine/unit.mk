# gsn_refine unit tests, run from the repository root
# Every size runs five traffic patterns in Verilator against the words of
# refine_golden.py, and one size runs its stalls again in the four-state
# simulator on the macro models.

REFINE_DIR := dv/unit/refine
REFINE_BUILD := $(BUILD)/refine
REFINE_GOLDEN := $(REFINE_DIR)/refine_golden.py
REFINE_PYTHON ?= python3

REFINE_FILES := rtl/gsn_defs.vh rtl/gsn_refine.v rtl/gsn_refine_hvote.v rtl/gsn_refine_ring.v \
  rtl/gsn_refine_vote.v rtl/gsn_refine_rlc.v rtl/gsn_refine_mode.v rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v rtl/gsn_ram_1r1w.v dv/checkers/gsn_refine_checker.sv dv/checkers/gsn_formal_rlc_checker.sv \
  dv/checkers/gsn_ram_sp_checker.sv dv/checkers/gsn_ram_1r1w_checker.sv dv/checkers/gsn_cover_refine.sv \
  dv/checkers/gsn_binds.sv $(REFINE_DIR)/gsn_refine_tb.sv
REFINE_SOURCES := +incdir+rtl $(filter-out %.vh,$(REFINE_FILES))

# Size: width, height, disparities, frames, golden seed, the least number of
# hold cycles that the stall runs must see, and whether the RAM uses macros.
# Two frames of eight rows fit the ring, so the smallest size never holds.
REFINE_SIZES := w48_h20 w48_h13 w12_h8 w24_h11 w16_h19 w12_h9 w12_h15
REFINE_w48_h20 := 48 20 32 8 11 1 0
REFINE_w48_h13 := 48 13 16 8 12 1 1
REFINE_w12_h8 := 12 8 8 10 13 0 0
REFINE_w24_h11 := 24 11 128 8 14 1 0
REFINE_w16_h19 := 16 19 16 8 17 1 0
# Odd heights at the narrowest width, where a frame's last single-row tail job can find every
# vote slot taken while the next frame's pairs come at 4W
REFINE_w12_h9 := 12 9 8 10 17 1 0
REFINE_w12_h15 := 12 15 8 10 18 1 0
REFINE_FOUR_STATE := w48_h13

# The full width and the layout width, run with the output always ready, for
# the tail time. The layout width runs on the macro models, as it is laid out.
REFINE_WIDE_SIZES := w1920_h12 w640_h12
REFINE_w1920_h12 := 1920 12 128 3 15 0 0
REFINE_w640_h12 := 640 12 32 3 16 0 1

# Runs: output ready (always, random, long stalls), bubble slot pairs between
# pairs, random freezes in percent, cycles from hold to the freeze, rows sent
# back to back in each stream (so the next frame arrives during the tail), and
# the output withheld on top of that (never, random stretches, for a while
# from each frame's last row on)
REFINE_RUNS := smooth random stall stall1 packed tail_withheld tail_busy tail_packed
REFINE_smooth := +ready=0 +gap=0
REFINE_random := +ready=1 +gap=3 +freeze=10
REFINE_stall := +ready=2 +gap=1 +hold_delay=2
REFINE_stall1 := +ready=2 +gap=0 +hold_delay=1 +freeze=5
REFINE_packed := +ready=2 +gap=0 +pack=1 +hold_delay=2
REFINE_tail_withheld := +ready=0 +gap=0 +pack=1 +withhold=2 +hold_delay=2
REFINE_tail_busy := +ready=1 +gap=0 +pack=1 +withhold=1 +freeze=5
REFINE_tail_packed := +ready=0 +gap=0 +pack=1

# Vote slots: in a frame of odd height over 16 rows, the output is withheld
# once the row above the frame's last 16 has left, so those rows fill the
# ring. The oldest job then has one row left, and with seven full jobs it
# takes all eight slots, so the single-row job at the bottom must wait for
# the read-out. Frames are 100 slot pairs apart, because a next frame that
# came at once would find the ring full and freeze the last pair in the
# pipeline, before the tail starts. Every frame's bottom job must wait, and
# the next frame must find the ring full.
REFINE_SLOT_SIZES := w16_h19
REFINE_slot_wait := +ready=0 +gap=0 +blank=100 +withhold=3 +hold_delay=2 +min_slot_wait=8 +min_hold=1

# With the output always ready, a frame's last word must leave within the
# words of row H-9 and of the eight tail rows at one a cycle, plus the
# pipeline, which the tail at one column every four cycles would not meet. The
# same runs must never hold the pipeline, so a tail never slows the next frame.
refine_tail_max = $(shell echo $$((9 * $(call refine_word,$(1),1) + 256)))

refine_word = $(word $(2),$(REFINE_$(1)))
refine_params = -GIMG_WIDTH=$(call refine_word,$(1),1) -GIMG_HEIGHT=$(call refine_word,$(1),2) \
  -GNUM_DISP=$(call refine_word,$(1),3) \
  $(if $(filter 1,$(call refine_word,$(1),7)),-DGSN_MACROS $(MACRO_MODELS))
refine_plusargs = +dir=$(REFINE_BUILD)/$(1)/data +frames=$(call refine_word,$(1),4) +seed=$(SEED) \
  $(REFINE_$(2)) $(if $(filter stall%,$(2)),+min_hold=$(call refine_word,$(1),6)) \
  $(if $(filter smooth tail_packed,$(2)),+tail_max=$(call refine_tail_max,$(1)) +max_hold=0)

define REFINE_SIZE
$(REFINE_BUILD)/$(1)/data/expect.hex: $(REFINE_GOLDEN) dv/model/gsn_refine.py
	@mkdir -p $(REFINE_BUILD)/$(1)/data
	$(REFINE_PYTHON) $(REFINE_GOLDEN) --width $(call refine_word,$(1),1) \
	  --height $(call refine_word,$(1),2) --disp $(call refine_word,$(1),3) \
	  --frames $(call refine_word,$(1),4) --seed $(call refine_word,$(1),5) \
	  --out $(REFINE_BUILD)/$(1)/data

$(REFINE_BUILD)/$(1)/sim: $(REFINE_FILES) $(MACRO_MODELS)
	@mkdir -p $(REFINE_BUILD)/$(1)
	$(call verilator_build,refine/$(1),gsn_refine_tb,$(call refine_params,$(1)) $(REFINE_SOURCES)) \
	  > $(REFINE_BUILD)/$(1)/build.log 2>&1 || { tail -n 30 $(REFINE_BUILD)/$(1)/build.log; exit 1; }

TEST_BUILDS += $(REFINE_BUILD)/$(1)/sim $(REFINE_BUILD)/$(1)/data/expect.hex
endef

define REFINE_RUN
.PHONY: refine_$(1)_$(2)
refine_$(1)_$(2): $(REFINE_BUILD)/$(1)/sim $(REFINE_BUILD)/$(1)/data/expect.hex
	$(REFINE_BUILD)/$(1)/sim $(VERILATOR_RUN_FLAGS) $(call refine_plusargs,$(1),$(2)) 2>&1 \
	  | tee $(REFINE_BUILD)/$(1)/$(2).log
	@$(call expect_line,$(REFINE_BUILD)/$(1)/$(2).log,PASS)

TESTS += refine_$(1)_$(2)
endef

define REFINE_FOUR_STATE_SIZE
.PHONY: refine_$(1)_4state
refine_$(1)_4state: $(REFINE_FILES) $(REFINE_BUILD)/$(1)/data/expect.hex
	$(call sim_run,refine/$(1)_4state,gsn_refine_tb,$(call refine_params,$(1)) $(REFINE_SOURCES), \
	  $(call refine_plusargs,$(1),stall))
	@$(call expect_line,$(REFINE_BUILD)/$(1)_4state/run.log,PASS)

TESTS += refine_$(1)_4state
endef

$(foreach size,$(REFINE_SIZES) $(REFINE_WIDE_SIZES),$(eval $(call REFINE_SIZE,$(size))))
$(foreach size,$(REFINE_SIZES),$(foreach run,$(REFINE_RUNS),$(eval $(call REFINE_RUN,$(size),$(run)))))
$(foreach size,$(REFINE_WIDE_SIZES),$(eval $(call REFINE_RUN,$(size),smooth)))
$(foreach size,$(REFINE_SLOT_SIZES),$(eval $(call REFINE_RUN,$(size),slot_wait)))
$(foreach size,$(REFINE_FOUR_STATE),$(eval $(call REFINE_FOUR_STATE_SIZE,$(size))))

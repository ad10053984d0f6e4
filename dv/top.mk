# Top-level tests: gsn_top against the reference model's cases

TB_SOURCES := dv/tb/gsn_tb_if.sv dv/tb/gsn_tb_pkg.sv dv/tb/tb_gsn_top.sv
TB_DEPENDS := $(wildcard rtl/*.v rtl/*.vh rtl/*.f) $(WAIVERS) $(CHECKERS) $(TB_SOURCES)
TB_MAKE_CASE := dv/tests/cases/make_case.py
TB_OWN_CASES := dv/tb/tb_cases.py

# Builds: width, height and disparities
TB_SIZE_small := 64 24 16
TB_SIZE_odd := 64 25 16
TB_SIZE_short := 64 8 16
TB_SIZE_tall := 32 160 8
TB_SIZE_full := 1920 32 128
TB_SIZE_lag := 1920 72 128
TB_SIZE_band := 1920 128 128
TB_SIZE_layout := 640 1200 32
TB_SIZE_proof := 12 8 8
TB_SIZE_mid := 96 40 32
TB_SIZE_wide := 160 48 32
TB_SIZES := small odd short tall full lag band layout proof mid wide

tb_defines = -DGSN_IMG_WIDTH=$(word 1,$(TB_SIZE_$(1))) -DGSN_IMG_HEIGHT=$(word 2,$(TB_SIZE_$(1))) \
  -DGSN_NUM_DISP=$(word 3,$(TB_SIZE_$(1)))
tb_sources = $(call tb_defines,$(1)) -F rtl/gsn.f $(CHECKERS) $(TB_SOURCES)
tb_sim = $(BUILD)/tb_sim_$(1)/sim

TEST_BUILDS += $(foreach size,$(TB_SIZES),$(call tb_sim,$(size)))

$(BUILD)/tb_sim_%/sim: $(TB_DEPENDS)
	$(call verilator_build,tb_sim_$*,tb_gsn_top,$(call tb_sources,$*))

# The cases of these sizes run for seconds each.
$(foreach size,small odd short proof mid wide,$(eval $(call tb_sim,$(size)): VERILATOR_OPT := -O1))

# Cases of the reference model, by build
TB_CASES_small := regs random_texture planes steps slanted offset_mid offset_width offset_clamp \
  textureless no_paths uniq_off uniq_strict lrc_off lrc_tolerance0 subpix_off refine_off checks_off \
  p1_above_p2 penalty_max penalty_zero edge_low arm_wide arm_zero input_bits_9 input_bits_10 input_bits_11 input_bits_12 \
  input_bits_8_noise input_bits_low input_bits_high shadow_mid_frame commit_during_drain go_late \
  go_clear back_to_back \
  rate_max backpressure backpressure_heavy right_skew map map_double_buffer reset_between_frames irq \
  $(foreach eye,l r,$(addprefix err_$(eye)_,short_line first_line_short long_line short_frame \
    long_frame last_line_no_tlast mid_line_no_tlast sof_mid_line missing_tuser)) \
  paths_all_future vertical_vote_future vertical_vote_planes_future rect_identity_future \
  rect_misaligned_future temporal_future
TB_CASES_odd := odd_height
TB_CASES_short := frame_skipped
TB_CASES_full := full_width full_width_future

# Cases of dv/tb/tb_cases.py
TB_OWN_small := shadow_split map_bresp_error map_drop lag_latency400 burst_full_rate no_blanking \
  rect_latency400_future rect_rresp_error_future rect_late_grid_future rect_reset_mid_read_future \
  seam_no_blank_future temporal_latency400_future temporal_prev_late_future temporal_moving_future \
  rect_left_grid_late rect_right_grid_late rect_seam_grid_late rect_left_grid_underrun \
  rect_left_grid_row1
TB_OWN_odd := backpressure_odd
# Output holds across a seam of two 25-row frames, from a row where the odd frame's last jobs then
# take all eight vote slots and from one where the frame's last pairs are held too
TB_OWN_odd += seam_hold_odd_row7 seam_hold_odd_row3
# The row-7 hold cut by a reset while A's last jobs hold all eight vote slots and its tail is unfinished.
# The cut frames leave fewer words than the model's, so check_case.py does not run on it (below).
TB_RESET_odd := seam_hold_odd_reset
TB_OWN_tall := tall_rate_max tall_no_blanking tall_port_events rect_zoom_roll_future out_hold_release gate_floor_drop \
  gate_hold_lag gate_floor_drop_backpressure gate_mirror_release
TB_OWN_lag := lag_identity lag_identity_slow lag_shift_up_future lag_shift_down_future lag_split_future \
  lag_stall_future seam_future seam_short_blank_future lag_line1_gap temporal_seam_future \
  seam_down4_no_blank seam_down5_p6666 lag_reach_step2 seam_period_change gate_seam_full_span \
  gate_seam_full_span_words gate_seam_full_span_down4
TB_OWN_band := lag_band_step_future
TB_OWN_layout := lag_layout_identity lag_layout_shift_up_future lag_layout_stall_future \
  lag_layout_left_fall_future
TB_OWN_proof := lag_proof_identity
# Inside the lag envelope, so the checker asserts the drain proof's assumptions
TB_PLUSARGS_tb_lag_proof_identity := +drain_assumptions

# Output-side catch-up: lag, input ready and envelope checked at the ports by check_case.py
TB_OWN_lag += seam_p6666_future lag_back_to_back lag_back_to_back_slow rect_row0_latency400_future
TB_OWN_layout += lag_layout_shift_down_future lag_layout_bottom_steps_future lag_layout_magnify3_future \
  lag_layout_stall31_future out_hold_shift_down_future lag_layout_crowded_steps_future

# Tests that run for about five minutes or more on a loaded machine (a layout-size case took 2.3
# minutes to write and 2.7 to run at a load of about 40 on 8 cores, the 1920 x 128 band case 3.5
# and 3)
TB_LONG := $(addprefix tb_,lag_layout_shift_down_future lag_layout_bottom_steps_future \
  lag_layout_magnify3_future lag_layout_stall31_future out_hold_shift_down_future \
  lag_layout_crowded_steps_future lag_band_step_future)

# Random grid maps, a few seeds of each size, and the mirrored maps of review S7
TB_OWN_small += $(addprefix rect_stress_small_,6 12 17 19 22 27 33 40) rect_mirror_newest_small
TB_OWN_mid := $(addprefix rect_stress_mid_,2 4 9 13 28) rect_mirror_newest_mid
TB_OWN_wide := $(addprefix rect_stress_wide_,3 5 8 9 12) rect_mirror_newest_wide
TB_OWN_tall += rect_mirror_newest_tall
TB_OWN_lag += lag_lines1to4_gap

# Write gate windows at the top level: a drop of the pair reach, one eye far above the pair's
# span and a cancelled frame. Those with one eye far from the other run two or three times
# (below).
TB_OWN_tall += gate_fold
TB_TWO_RUN_tall := gate_pair_far

# Late grid rows at 1920 x 72, where the first row waits for the whole frame's reach and the input
# reaches the write gate
TB_OWN_lag += rect_late_grid_held_future rect_left_grid_underrun_held

# Late grid rows on 160-row frames at one pixel a cycle, where the input does wait at the write gate
TB_TWO_RUN_tall += rect_late_grid_gate

# A source line paused by 10,000 cycles, on the identity map and on a mirrored map whose rows
# can't stream, with the bound on late rows checked at the ports
TB_OWN_lag += lag_line_pause lag_line_pause_mirror

# Per-client read limits under held reads at the fastest pixel rate, and a reset with all 16
# reads open
TB_OWN_lag += read_left_held_prev read_grids_held_prev read_reset_at_limits read_order_start
TB_OWN_lag += read_seam_cap read_seam_cap_grids_held read_cap_row0_latency400
TB_OWN_tall += read_cap_left_held_into_temporal read_cap_prev_left_held read_cap_end_after_cancel
TB_OWN_small += read_prev_rresp_error read_cancel_temporal

# Output held for 20 line periods at P = 6,666, where the output buffer fills during the recovery
TB_OWN_lag += out_hold_p6666

# Bound checkers at short resets of the late units, while the reads of a frame are asked for and
# while its rows come in, and at a cancel that takes back a look-ahead offer
TB_OWN_proof += reset_after_start reset_in_rows
TB_OWN_full := lone_eye_cancel_full

# Input lines that pause part way or arrive slower than the census reads them
TB_OWN_small += $(addprefix line_,$(addsuffix _small,pause_identity pause_grid slow_identity slow_grid))
TB_OWN_mid += $(addprefix line_,$(addsuffix _mid,pause_identity pause_grid slow_identity slow_grid))

# Samples of the newest source row, pair starts past the frame, tail rows after a slow frame and
# the pace stress of eight frames a run at 12 x 8
TB_OWN_proof += rect_wait_slow_line rect_wait_line_pause pair_tail_seam_down4 pair_tail_seam_slow \
  pair_flip_first_frame tail_rows_after_slow_frame tail_rows_after_slow_identity
TB_OWN_proof += $(addprefix pace_stress_proof_,1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20 21 22 23 24)

# Seams without vertical blanking at 32 and 64 columns, where the later frame's first rows share
# source row 0 and its own pairs vote them behind the earlier frame's last pairs
TB_OWN_small += seam_group_down4_up4_small
TB_OWN_tall += seam_group_down4_up6_tall seam_group_down8_up6_tall

# Output holds on 160-row frames back to back, one that ends among the earlier frame's last rows
# and a short one inside it
TB_OWN_tall += seam_hold_tall out_hold_short_tall

# A flat band of 33 rows on one source row at 32 columns, whose pairs run back to back while the
# band's first rows wait in refinement for their deadlines
TB_OWN_tall += flat_band_top_tall

# Groups of 14 and 15 rows on one source row at the top of two 32 x 160 frames back to back, whose
# first rows leave on the room bound N
TB_OWN_tall += band_groups_top_tall

# Random newest-row waits (rolled, magnified and mirrored maps, 1 to 8 cycles a pixel, one eye behind,
# lines paused where samples read), the pace sweep (slower pixels, one eye behind, maps whose reach
# falls at the bottom) and resets around the events of a frame, each on a few fixed seeds
TB_OWN_proof += $(addprefix rect_wait_sweep_proof_,2 8 16 45) $(addprefix pace_sweep_proof_,1 2 3 4 70)
TB_OWN_tall += $(addprefix rect_wait_sweep_tall_,1 2 9)

# Newest-row waits on magnified maps (1.09 to 1.13) with frames back to back, where refinement may hold
# the pipeline with the output ready only once its record ring is full
TB_OWN_tall += $(addprefix rect_wait_sweep_tall_,26 35)

# $(call tb_test,TEST,GENERATOR,CASE,SIZE,CHECK)
# The test writes the case, runs it and, with CHECK set, checks quality, tolerances, lag and input holds.
# The case checker also runs after a failed run, so that a known failure still reports its holds.
define tb_test
TESTS += $(1)
TEST_NEEDS_$(1) := $(call tb_sim,$(4))
$(1): $(call tb_sim,$(4))
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	python3 $(2) $(3) $(BUILD)/$(1)/case
	$(call tb_sim,$(4)) $(VERILATOR_RUN_FLAGS) $$(TB_PLUSARGS_$(1)) +case=$(BUILD)/$(1)/case +name=$(3) 2>&1 | tee $(BUILD)/$(1)/run.log \
	  || touch $(BUILD)/$(1)/sim_failed
	$(if $(5),python3 dv/tests/cases/check_case.py $(BUILD)/$(1)/case || touch $(BUILD)/$(1)/check_failed)
	$(call expect_line,$(BUILD)/$(1)/run.log,TB PASS $(3))
	test ! -e $(BUILD)/$(1)/sim_failed
	$(if $(5),test ! -e $(BUILD)/$(1)/check_failed)
endef

$(foreach size,$(TB_SIZES),$(foreach name,$(TB_CASES_$(size)), \
  $(eval $(call tb_test,tb_$(name),$(TB_MAKE_CASE),$(name),$(size),yes))))
$(foreach size,$(TB_SIZES),$(foreach name,$(TB_OWN_$(size)), \
  $(eval $(call tb_test,tb_$(name),$(TB_OWN_CASES),$(name),$(size),yes))))

# $(call tb_probe_run,TEST,CASE,SIZE,DIR,OPTIONS)
# A run that only records the cycle in which every input beat was taken, in
# $(BUILD)/TEST/DIR. Its own result does not matter.
# $(call tb_checked_run,TEST,CASE,SIZE): the last run of a multi-run test and its checks
define tb_checked_run
	$(call tb_sim,$(3)) $(VERILATOR_RUN_FLAGS) +case=$(BUILD)/$(1)/case +name=$(2) 2>&1 | tee $(BUILD)/$(1)/run.log \
	  || touch $(BUILD)/$(1)/sim_failed
	python3 dv/tests/cases/check_case.py $(BUILD)/$(1)/case || touch $(BUILD)/$(1)/check_failed
	$(call expect_line,$(BUILD)/$(1)/run.log,TB PASS $(2))
	test ! -e $(BUILD)/$(1)/sim_failed
	test ! -e $(BUILD)/$(1)/check_failed
endef

define tb_probe_run
	python3 $(TB_OWN_CASES) --probe $(strip $(5) $(2)) $(BUILD)/$(1)/$(4)
	$(call tb_sim,$(3)) $(VERILATOR_RUN_FLAGS) +case=$(BUILD)/$(1)/$(4) +name=$(2) > $(BUILD)/$(1)/$(4)/run.log 2>&1 \
	  || true
endef

# $(call tb_test_probed,TEST,CASE,SIZE,ALIGNED)
# Cases whose frame pairing depends on how long the write gate holds each eye. The first run only
# records the cycle in which every input beat was taken. The model then pairs the frames at those
# cycles, and the last run is checked, the checker asking that it took every beat alike. With
# ALIGNED the case delays a start of frame by the lead the first run measured, a second run takes
# every beat with that delay, and the checked run is modelled on the second.
define tb_test_probed
TESTS += $(1)
TEST_NEEDS_$(1) := $(call tb_sim,$(3))
$(1): $(call tb_sim,$(3))
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
$(call tb_probe_run,$(1),$(2),$(3),first,)
$(if $(4),$(call tb_probe_run,$(1),$(2),$(3),second,--align $(BUILD)/$(1)/first))
	python3 $(TB_OWN_CASES) $(if $(4),--align $(BUILD)/$(1)/first --port-times $(BUILD)/$(1)/second,--port-times $(BUILD)/$(1)/first) $(2) $(BUILD)/$(1)/case
$(call tb_checked_run,$(1),$(2),$(3))
endef

$(foreach size,$(TB_SIZES),$(foreach name,$(TB_TWO_RUN_$(size)), \
  $(eval $(call tb_test_probed,tb_$(name),$(name),$(size),))))

# One eye far from the other across a seam of two paired frames, and a frame paired after a
# cancelled one
TB_THREE_RUN_tall := gate_pair_fold gate_pair_far_seam gate_pair_cancel

$(foreach size,$(TB_SIZES),$(foreach name,$(TB_THREE_RUN_$(size)), \
  $(eval $(call tb_test_probed,tb_$(name),$(name),$(size),aligned))))

# The left short-frame case again under the name of the late first pixel it
# once stopped at (review C2)
$(eval $(call tb_test,tb_late_first_short_frame,$(TB_MAKE_CASE),err_l_short_frame,small,yes))

# Late-row term at the previous row's last beat. The held cases first run the case without the
# hold, whose row times place one cycle of output hold at or just after a row's last beat.
$(eval $(call tb_test,tb_late_row_pause_small,$(TB_OWN_CASES),late_row_pause_small,small,yes))

# $(call tb_test_after,TEST,CASE,SIZE,BASE)
define tb_test_after
TESTS += $(1)
TEST_NEEDS_$(1) := $(call tb_sim,$(3))
$(1): $(call tb_sim,$(3))
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	python3 $(TB_OWN_CASES) $(4) $(BUILD)/$(1)/base
	$(call tb_sim,$(3)) $(VERILATOR_RUN_FLAGS) +case=$(BUILD)/$(1)/base +name=$(4) > $(BUILD)/$(1)/base/run.log 2>&1 \
	  || true
	python3 $(TB_OWN_CASES) --after $(BUILD)/$(1)/base $(2) $(BUILD)/$(1)/case
$(call tb_checked_run,$(1),$(2),$(3))
endef

$(eval $(call tb_test_after,tb_late_row_hold_last_beat,late_row_hold_last_beat,small,late_row_pause_small))
$(eval $(call tb_test_after,tb_late_row_hold_after_beat,late_row_hold_after_beat,small,late_row_pause_small))
$(eval $(call tb_test,tb_late_seam_pause_small,$(TB_OWN_CASES),late_seam_pause_small,small,yes))
$(eval $(call tb_test,tb_late_row_fast_lines,$(TB_OWN_CASES),late_row_fast_lines,small,yes))
$(eval $(call tb_test_after,tb_late_fast_hold_last_beat,late_fast_hold_last_beat,small,late_row_fast_lines))
$(eval $(call tb_test,tb_late_short_small,$(TB_OWN_CASES),late_short_small,small,yes))
$(eval $(call tb_test_after,tb_late_short_hold_last_beat,late_short_hold_last_beat,small,late_short_small))
$(eval $(call tb_test_after,tb_late_short_hold_after_beat,late_short_hold_after_beat,small,late_short_small))
$(eval $(call tb_test,tb_late_short4_small,$(TB_OWN_CASES),late_short4_small,small,yes))
$(eval $(call tb_test_after,tb_late_short4_hold_last_beat,late_short4_hold_last_beat,small,late_short4_small))

TB_LATE_CASES := late_row_pause_small late_row_hold_last_beat late_row_hold_after_beat late_seam_pause_small \
  late_row_fast_lines late_fast_hold_last_beat late_short_small late_short_hold_last_beat \
  late_short_hold_after_beat late_short4_small late_short4_hold_last_beat

# The frame cut by the reset leaves fewer words than the model's, which check_case.py refuses.
$(eval $(call tb_test,tb_reset_mid_frame,$(TB_OWN_CASES),reset_mid_frame,small,))
$(eval $(call tb_test,tb_reset_near_first_slot,$(TB_OWN_CASES),reset_near_first_slot,proof,))
$(eval $(call tb_test,tb_reset_in_output_hold,$(TB_OWN_CASES),reset_in_output_hold,tall,))
$(foreach name,$(TB_RESET_odd),$(eval $(call tb_test,tb_$(name),$(TB_OWN_CASES),$(name),odd,)))
$(foreach seed,1 2 3 8,$(eval $(call tb_test,tb_reset_sweep_proof_$(seed),$(TB_OWN_CASES),reset_sweep_proof_$(seed),proof,)))
# Counters across resets of 1 to 3 cycles that cut frames while they count underruns and overflows
$(foreach name,grid prev run,$(eval $(call tb_test,tb_reset_count_$(name),$(TB_OWN_CASES),reset_count_$(name),proof,)))

# Four-state runs in the simulator, from unknown register contents
# $(call tb_test_4state,TEST,GENERATOR,CASE)
define tb_test_4state
TESTS += $(1)
TEST_NEEDS_$(1) :=
$(1):
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	python3 $(2) $(3) $(BUILD)/$(1)/case
	$(call sim_run,$(1),tb_gsn_top,$(call tb_sources,small),+case=$(BUILD)/$(1)/case +name=$(3))
	$(call expect_line,$(BUILD)/$(1)/run.log,TB PASS $(3))
endef

$(eval $(call tb_test_4state,tb_regs_4state,$(TB_MAKE_CASE),regs))
$(eval $(call tb_test_4state,tb_random_texture_4state,$(TB_MAKE_CASE),random_texture))
$(eval $(call tb_test_4state,tb_reset_mid_frame_4state,$(TB_OWN_CASES),reset_mid_frame))

# Every case of the two generators has its test above.
TESTS += tb_case_list
TEST_NEEDS_tb_case_list :=
tb_case_list:
	mkdir -p $(BUILD)/$@
	{ python3 $(TB_MAKE_CASE) --list; python3 $(TB_OWN_CASES) --list; } | sort > $(BUILD)/$@/cases.txt
	echo $(strip $(foreach size,$(TB_SIZES),$(TB_CASES_$(size)) $(TB_OWN_$(size)) $(TB_TWO_RUN_$(size)) \
	  $(TB_THREE_RUN_$(size))) \
	  $(TB_LATE_CASES) reset_mid_frame reset_near_first_slot reset_in_output_hold $(TB_RESET_odd) \
	  $(addprefix reset_sweep_proof_,1 2 3 8) $(addprefix reset_count_,grid prev run)) | tr ' ' '\n' \
	  | sort > $(BUILD)/$@/targets.txt
	diff $(BUILD)/$@/cases.txt $(BUILD)/$@/targets.txt || \
	  { echo "cases without a test (<) or tests without a case (>)" >&2; exit 1; }

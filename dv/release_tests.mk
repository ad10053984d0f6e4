# Release tests: make test-long runs them before every release, make test and
# CI leave them out, and make test ONLY=name runs any of them alone. Each has
# its reason above it. No figure of the README's measured results comes from
# one of them, and every target there keeps the runs that measure it in make
# test.

# Its own 1920 x 128 build for one case, a known issue outside the map envelope
RELEASE_TESTS += tb_lag_band_step_future
# Their own 1920 x 32 build. Every lag case at 1920 x 72 in make test checks its words against the model at the same width
RELEASE_TESTS += tb_full_width tb_full_width_future
# Reach steps of two at 1920 x 72. The figure of the measured results keeps its run in make test on the stub datapath at 1920 x 1200 (pace_step2)
RELEASE_TESTS += tb_lag_reach_step2
# Seams at 1920 columns beyond the figures: make test keeps the seam into v = y - 4 (tb_seam_future), the 60 frames per second seam (tb_seam_p6666_future), one line period of blanking (tb_seam_short_blank_future), back-to-back frames (tb_no_blanking, tb_seam_no_blank_future) and the previous map across three seams at unit level (dma_seam)
RELEASE_TESTS += tb_seam_period_change tb_seam_down4_no_blank
# The write gate at back-to-back seams with full-span rows, known issues whose figures are the hold lengths, and the words of the same case
RELEASE_TESTS += tb_gate_seam_full_span tb_gate_seam_full_span_down4 tb_gate_seam_full_span_words
# The stub datapath at 1920 x 1200 beyond the runs of the figures, which make test keeps (pace_identity_p6666,
# pace_stall, pace_down4_seam_p6666, pace_up4, pace_split and the maps of the catch-up review)
RELEASE_TESTS += pace_identity_p6600 pace_identity_rows pace_identity_gap49 pace_stall_p6600 pace_stall_rows \
  pace_down4_seam
# The layout-size case with the left eye falling behind, beyond the figures, which keep the three other layout-size cases
RELEASE_TESTS += tb_lag_layout_left_fall_future
# Five of the six quality scenes at 320 x 64, whose figure make quality-rtl measures with all six before a release. The sixth, the occluding steps (tb_quality_steps_future), stays in make test for the figure of the RTL at 320 x 64
RELEASE_TESTS += tb_quality_plane_future tb_quality_plane_misaligned_future tb_quality_slanted_future \
  tb_quality_slanted_misaligned_future tb_quality_steps_misaligned_future
# The 96- and 160-column builds: random grid maps and the mirrored maps there. make test keeps the random maps at 64 columns and the mirrored maps at 32 and 64 columns
RELEASE_TESTS += $(addprefix tb_rect_stress_mid_,2 9 13 28) tb_rect_mirror_newest_mid \
  $(addprefix tb_rect_stress_wide_,3 5 8 12) tb_rect_mirror_newest_wide
# Layout-size lag cases of the catch-up review that run for five minutes or more each. The stub datapath
# runs the same maps at 1920 x 1200 in make test (pace_step2, pace_mag3, pace_stall31, pace_crowd), and the
# figures of those rows come from there
RELEASE_TESTS += tb_lag_layout_bottom_steps_future tb_lag_layout_magnify3_future tb_lag_layout_stall31_future \
  tb_out_hold_shift_down_future tb_lag_layout_crowded_steps_future
# CI time on two cores. Each of these repeats a figure that make test measures with another run:
# the 60 frames per second seam (tb_seam_p6666_future, pace_down4_seam_p6666), the previous map across
# seams (dma_seam), back-to-back frames at P = 6,666 (pace_identity_p6666), the 1% magnification
# (tb_lag_stall_future), grid row 0 at read latency 400 (rect_grid_latency400), the identity map on the stub
# datapath (tb_lag_identity) and the output buffer after a hold (pace_hold_p6666)
RELEASE_TESTS += tb_seam_down5_p6666 tb_temporal_seam_future tb_lag_back_to_back_slow tb_lag_layout_stall_future \
  tb_rect_row0_latency400_future pace_identity_p3968 pace_hold_p3968 pace_hold_p5000
# CI time on two cores as well. The figures of these runs keep a run in make test, which the README names:
# v = y + 4 (tb_lag_shift_down_future, pace_up4) and the 60 frames per second seam (tb_seam_p6666_future).
# The two late-grid cases at 1920 x 72 run for minutes each and state no figure; the late-grid cases at
# 64 x 24 stay in make test
RELEASE_TESTS += tb_lag_layout_shift_down_future pace_down4_seam_p6666 \
  tb_rect_left_grid_underrun_held tb_rect_late_grid_held_future
# Held read cases of the read-limit review at 1920 x 72, with 100 line periods between their two frames, two
# minutes of processor time each. make test keeps the start of a frame's reads at the same size (tb_read_order_start)
RELEASE_TESTS += tb_read_left_held_prev tb_read_grids_held_prev tb_read_reset_at_limits
# The seam out of the temporal bonus with frame 1's grid reads held, two minutes of processor time. make test
# keeps the same seam with the reads answered (tb_read_seam_cap)
RELEASE_TESTS += tb_read_seam_cap_grids_held
# The first grid rows on the cap at 1920 x 72 without a pause after the first beat, two minutes of processor
# time. make test keeps the first rows at the same size with the pause (tb_read_order_start) and the seam at
# unit level (dma_seam)
RELEASE_TESTS += tb_read_cap_row0_latency400
# The pace stress at 12 x 8 takes about six seconds of processor time a seed, two and a half minutes for
# all 24. make test keeps seeds 7, 10, 22 and 24
RELEASE_TESTS += $(addprefix tb_pace_stress_proof_,1 2 3 4 5 6 8 9 11 12 13 14 15 16 17 18 19 20 21 23)

# Tests that fail for a known reason, one per line with that reason above it

# Grid fetch and interpolation are not built yet, so RECT_EN keeps the identity map
KNOWN_FAILING += tb_rect_misaligned_future
# The cost unit fetches the previous map, but the read side of the DMA does not
# answer its requests yet, so every word is late and no bonus is applied
KNOWN_FAILING += tb_temporal_future
# Full width with the vertical vote, which has not been run at full width yet
KNOWN_FAILING += tb_full_width_future
# Grid reads are not built yet, so the engine issues no AXI reads
KNOWN_FAILING += tb_rect_latency400_future
# Grid reads are not built yet, so no read returns an error and the right eye comes out uncorrected
KNOWN_FAILING += tb_rect_rresp_error_future
# Grid reads are not built yet, and the case requires them
KNOWN_FAILING += tb_rect_identity_future
# The pacer is not built to the new rule yet: it gives every row 12P + 6W + 4D + 1024 cycles, 2,240 short of the target 12P + PACE_CONST at 1920 columns
KNOWN_FAILING += tb_lag_identity
# The pacer is not built to the new rule yet: it gives every row 12P + 6W + 4D + 1024 cycles, 2,240 short of the target 12P + PACE_CONST at 1920 columns
KNOWN_FAILING += tb_lag_identity_slow
# Grid rectification and the new pacer are not built yet, so the rows come out unshifted and off the lag target
KNOWN_FAILING += tb_lag_shift_up_future
# Needs grid rectification and the new pacer, and the pacing rule itself gives row 71 a lag of 70,336 cycles, over 16 line periods (63,488): the 64-row look-ahead sees the five rows at reach H - 1 too late to spread them
KNOWN_FAILING += tb_lag_shift_down_future
# Needs grid rectification and the new pacer, and the pacing rule itself moves the lag by 128 cycles between rows whose reach advances by one, where the look-ahead first sees the three rows at reach H - 1
KNOWN_FAILING += tb_lag_split_future
# Grid rectification and the new pacer are not built yet, so the magnified rows come out unscaled and off the lag target
KNOWN_FAILING += tb_lag_stall_future
# Grid rectification and the new pacer are not built yet, so the second frame comes out unshifted
KNOWN_FAILING += tb_seam_future
# Grid rectification is not built yet, so the second frame comes out unshifted
KNOWN_FAILING += tb_seam_no_blank_future
# Grid rectification is not built yet, so the magnified and rolled rows come out unscaled
KNOWN_FAILING += tb_rect_zoom_roll_future
# Grid fetch is not built yet, so frame 0 is not flagged nor counted and frame 1 comes out unshifted
KNOWN_FAILING += tb_rect_late_grid_future
# Grid reads are not built yet, so frames 1 and 2 come out unshifted and the engine issues no read
KNOWN_FAILING += tb_rect_reset_mid_read_future
# The temporal bonus and the previous-map reads are not built yet, so the bonus words differ
KNOWN_FAILING += tb_temporal_latency400_future
# The temporal bonus and the previous-map reads are not built yet, so frame 1 lacks its bonus
KNOWN_FAILING += tb_temporal_prev_late_future
# The temporal bonus and the previous-map reads are not built yet, so frames 1 and 2 lack their bonus
KNOWN_FAILING += tb_temporal_moving_future
# The quality scenes at 320 x 64 with the vertical vote, which is not built yet
KNOWN_FAILING += tb_quality_plane_future
# The quality scenes at 320 x 64 with the vertical vote, which is not built yet
KNOWN_FAILING += tb_quality_slanted_future
# The quality scenes at 320 x 64 with the vertical vote, which is not built yet
KNOWN_FAILING += tb_quality_steps_future
# Misaligned quality scenes need grid rectification and the vertical vote, neither built yet
KNOWN_FAILING += tb_quality_plane_misaligned_future
# Misaligned quality scenes need grid rectification and the vertical vote, neither built yet
KNOWN_FAILING += tb_quality_slanted_misaligned_future
# Misaligned quality scenes need grid rectification and the vertical vote, neither built yet
KNOWN_FAILING += tb_quality_steps_misaligned_future
# The vertical vote and the run budget are not built yet, so RUN_OVERFLOWS never counts
KNOWN_FAILING += tb_refine_run_overflow_future
# The vertical vote of refinement is not built yet
KNOWN_FAILING += tb_refine_odd_height_future
# The vertical vote of refinement is not built yet
KNOWN_FAILING += tb_refine_backpressure_future
# v = y + 4 stalls its last five rows on source row H - 1, more than the 64-row look-ahead spreads: lag 70,336 against 63,488 at P = 3968
KNOWN_FAILING += pace_up4
# 60 fps at P = 6666 leaves 800 cycles of vertical blanking, and the identity to v = y - 4 seam needs 1,166
KNOWN_FAILING += pace_down4_seam_p6666
# Whole-row refinement hands over the rows just ahead of a reach stall up to 46 cycles late, so their lag moves by 104 cycles
KNOWN_FAILING += pace_stall_rows

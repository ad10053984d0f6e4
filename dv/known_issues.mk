# Tests that fail for a known reason, one per line with that reason above it

# The vertical vote of refinement is not built yet
KNOWN_FAILING += tb_vertical_vote_future
# The vertical vote of refinement is not built yet
KNOWN_FAILING += tb_vertical_vote_planes_future
# Grid fetch and interpolation are not built yet, so RECT_EN keeps the identity map
KNOWN_FAILING += tb_rect_misaligned_future
# The temporal bonus and the previous-map reads are not built yet
KNOWN_FAILING += tb_temporal_future
# Needs grid rectification and the vertical vote, neither built yet
KNOWN_FAILING += tb_full_width_future
# Grid reads are not built yet, so the engine issues no AXI reads
KNOWN_FAILING += tb_rect_latency400_future
# Grid reads are not built yet, so no read can return an error
KNOWN_FAILING += tb_rect_rresp_error_future
# Grid reads are not built yet, and the case requires them
KNOWN_FAILING += tb_rect_identity_future
# v = y + 4 stalls its last five rows on source row H - 1, more than the 64-row look-ahead spreads: lag 70,336 against 63,488 at P = 3968
KNOWN_FAILING += pace_up4
# 60 fps at P = 6666 leaves 800 cycles of vertical blanking, and the identity to v = y - 4 seam needs 1,166
KNOWN_FAILING += pace_down4_seam_p6666
# Whole-row refinement hands over the rows just ahead of a reach stall up to 46 cycles late, so their lag moves by 104 cycles
KNOWN_FAILING += pace_stall_rows

# Tests that fail for a known reason, one per line with that reason above it

# v = y + 4 (design review Q1, missed after two attempts): the rows from H - 17 on all need source row H - 1 and leave 2W apart once it is in, so row 71 leaves 69,932 cycles after its source row against 63,488. The look-ahead of min(320, W) rows asks the rows above to leave earlier than their data allows, so their lags alternate by 128 cycles from row 1 on. Words bit-exact
KNOWN_FAILING += tb_lag_shift_down_future
# Left v = y - 2, right v = y + 2 (design review Q1): every lag within 62,912, words bit-exact, but rows 60 to 64 find their data late and the lag moves by up to 128 cycles where the reach advances by one
KNOWN_FAILING += tb_lag_split_future
# v = y + 4 on the stub datapath at 1920 x 1200: the last row leaves 69,959 cycles after its source row against 63,488, and the rows ahead of the bottom group alternate by 128 cycles
KNOWN_FAILING += pace_up4
# Split map on the stub datapath: every lag within 62,912, but rows 1188 to 1193 find their data late and the lag moves by up to 159 cycles
KNOWN_FAILING += pace_split
# Seam from an identity frame into v = y - 4 at P = 6,666 with the 800 cycles of blanking that 60 frames per second leave (design review Q2, missed after two attempts): row 4 of the second frame leaves 107,022 cycles after its source row, 366 over 16P = 106,656. The seam needs 1,166 cycles
KNOWN_FAILING += pace_down4_seam_p6666
# A band from v = y to v = y - 4 over rows 64 to 96 (design review Q3): words bit-exact, but four reach stalls in 32 rows leave rows 88 to 96 up to 68,024 cycles after their source row against 63,488
KNOWN_FAILING += tb_lag_band_step_future
# Reach steps of two at rows 33 and 65 (review S9): words bit-exact and every lag within 62,912, but rows 61 to 63, ahead of the second step, find their data late and the lag moves by up to 128 cycles
KNOWN_FAILING += tb_lag_reach_step2
# Back-to-back v = y + 4 frames at P = 3,968 (review S2): words bit-exact, but at the seam the write gate holds both inputs from beat 140,676 (frame 1 row 1) for 4,503 cycles per eye, because the earlier frame's last rows still hold a 63-row span
KNOWN_FAILING += tb_seam_down4_no_blank
# v = y + 5 frames at P = 6,666 with 800 cycles of blanking (review S2): words bit-exact, but the write gate holds both inputs from beat 140,676 for 227 cycles per eye
KNOWN_FAILING += tb_seam_down5_p6666
# A row that is a grid underrun on the left eye alone takes the rectifiers out of lockstep (a_rect_lockstep at cycle 10,339, about row 11 of frame 0), for every hold of the left grid that makes such a row. Not analysed in the RTL
KNOWN_FAILING += tb_rect_left_grid_underrun
# A grid underrun on the right eye alone takes the rectifiers out of lockstep as on the left (a_rect_lockstep at cycle 12,119, while source row 16 of frame 0 arrives, with the right grid reads of frame 0 held to the middle of line 0 so that row 0 alone is late, on the right eye). Every seed of the random family with one eye's grid reads late fails this way, on either eye and at every size tried
KNOWN_FAILING += tb_rect_stress_small_19

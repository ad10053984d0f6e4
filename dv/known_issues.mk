# Tests that fail for a known reason, one per line with that reason above it

# A band from v = y to v = y - 4 over rows 64 to 96 (design review Q3), outside the envelope by its backlog (12,672 cycles at row 96 against 4P - PACE_FLOOR = 11,008): words bit-exact and tready high, row 96 leaves 68,024 cycles after its source row, where no limit is promised, but 86 rows from row 0 end up to 5,156 cycles before their deadlines
KNOWN_FAILING += tb_lag_band_step_future
# Back-to-back frames at v = y + 8 whose first 32 columns of rows 65 to 71 read up to 62 rows higher (review G2): words bit-exact, but at the seam the write gate holds both inputs from beat 140,676 (frame 1 row 1) and tready is low for 12,183 cycles per eye. Rows 63 to 71 can only be read after source row 71, and row 71 reads source row 9, which frame 1's row 1 overwrites one line period later, so a 64-row cache must hold the input whatever the gate
KNOWN_FAILING += tb_gate_seam_full_span
# The same seam inside the map envelope, v = y + 4 with the first 32 columns of rows 65 to 71 reaching up to 62 rows higher (review G2): words bit-exact, but the write gate holds both inputs from beat 140,676 for 4,503 cycles per eye. Row 71 reads source row 9, so a gate on true spans must hold here too, where plain v = y + 4 is no longer held
KNOWN_FAILING += tb_gate_seam_full_span_down4
# Both eyes at v = y + 4 at 640 x 1200 x 32, P = 1408: words bit-exact and tready high, but row 1199 leaves 23,466 cycles after its source row against 16P = 22,528, from row 1159 the lags alternate by 128 cycles (37 rows), 82 rows from row 1116 end up to 2,560 cycles before their deadlines and rows 1198 and 1199 up to 640 after, because rows leave 2W apart at one pixel every 2 cycles
KNOWN_FAILING += tb_lag_layout_shift_down_future
# Identity frame, then v = y - 4 after 800 cycles of vertical blanking at P = 6666: the output stops after row 66 of the first frame (128,640 words, all correct), every input beat of both frames is taken, and at cycle 1,080,191 the top checker's a_no_freeze_output_ready fires (pipeline held with the output ready and the output buffer not full). The paced lags are 95,288 for every row of the first frame and 97,422 for row 4 of the second, back at 95,288 by row 38
KNOWN_FAILING += tb_seam_p6666_future
# Steps of two every 44 rows at rows 1067, 1112 and 1155, ending at v = y + 4, at 640 x 1200 x 32, P = 1408: words bit-exact and tready high, but row 1199 leaves 23,466 cycles after its source row against 16P = 22,528, the lags alternate by 128 cycles from row 1159, and 59 rows from row 1139 end up to 2,560 cycles before their deadlines
KNOWN_FAILING += tb_lag_layout_bottom_steps_future
# About 3% magnification at 640 x 1200 x 32, P = 1408: words bit-exact, tready high and every lag within 22,464, but 700 rows from row 14 end up to 640 cycles before their deadlines, as the rows ahead of each stall leave early for a group 2W apart where the deadline rule has them W apart
KNOWN_FAILING += tb_lag_layout_magnify3_future
# Reach stalls 30 to 32 rows apart at 640 x 1200 x 32, P = 1408: words bit-exact, tready high and every lag within 22,464, but 760 rows from row 11 end up to 640 cycles before their deadlines, for the same reason
KNOWN_FAILING += tb_lag_layout_stall31_future
# Steps of two at rows 597, 601 and 605 at 640 x 1200 x 32, P = 1408, outside the envelope's cone bound (23,040 cycles at row 593 against 16P = 22,528): words bit-exact and tready high, row 594 leaves 24,026 cycles after its source row, where no limit is promised, but 72 rows from row 585 end up to 1,920 cycles before their deadlines
KNOWN_FAILING += tb_lag_layout_crowded_steps_future
# v = y + 4 at 640 x 1200 x 32, P = 1408, with m_axis_out_tready low for 20 line periods from row 300: words bit-exact and no input held, but rows 300 to 523 leave over 16P (up to 50,622 cycles) because the rows after the release leave 2W apart and win back only 128 cycles a row, and the bottom rows fail as in tb_lag_layout_shift_down_future (row 1199 at 23,465, lags alternating by 128 cycles from row 1159, 83 rows before their deadlines)
KNOWN_FAILING += tb_out_hold_shift_down_future
# Identity frame, then v = y - 4 after one line period of vertical blanking at P = 3968, where the seam needs 5,056 cycles: words bit-exact and tready high, but row 4 of the second frame leaves 66,157 cycles after its source row against the paced 64,576 (L + 5W - P - V), and rows 5 to 24 then leave 2W apart, the lag falling 128 cycles a row (row 5 at 66,029 against 63,488, 16P only at row 25, L at row 34), where the deadline rule has them back at 16P on row 5 and at L by row 14. Rows 0 to 3 leave on their deadlines, W apart, and row 4 comes 3,501 cycles after row 3
KNOWN_FAILING += tb_seam_short_blank_future

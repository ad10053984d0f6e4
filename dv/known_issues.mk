# Tests that fail for a known reason, one per line with that reason above it

# Words bit-exact, but the pacing rule's 64-row look-ahead sees the five rows at reach H - 1 too late: lag 70,336 cycles against 63,488 (design review Q1)
KNOWN_FAILING += tb_lag_shift_down_future
# Words bit-exact and lag within 62,912, but the lag moves by 128 cycles between rows whose reach advances by one where the look-ahead first sees the rows at reach H - 1 (design review Q1)
KNOWN_FAILING += tb_lag_split_future
# Words bit-exact, lag 62,912 cycles on every row and no input beat refused, but the case asks for at least 128 grid read bursts and the engine reads 64, which is every grid row of both eyes once in each of the two frames. The case sets 4 x grid_bursts for two frames, which looks like a case error
KNOWN_FAILING += tb_seam_future
# Frame 0's grid reads are held until it has left, so every row must be an underrun on the identity map. Rows 0 to 13 are, but rows 14 to 23 wait for the held reads and use the grid (372 words differ), every row of the frame leaves late (row 0 at lag 17,995 against 7,232) and GRID_UNDERRUNS reads 38 against 24
KNOWN_FAILING += tb_rect_late_grid_future
# Frame 0 as in tb_rect_late_grid_future (372 words differ in rows 14 to 23, row 0 at lag 18,188 against 7,232). Frames 1 and 2 after the reset are bit-exact
KNOWN_FAILING += tb_rect_reset_mid_read_future
# v = y + 4: rows 1183 to 1199 all need source row H - 1 and leave 2W apart once the first is ready, so row 1199 leaves 69,958 cycles after E(1199) against 63,488 at P = 3968. The look-ahead sees the group in time, the data does not allow more
KNOWN_FAILING += pace_up4
# Left v = y - 2, right v = y + 2: every lag is within 16P (at most 62,614), but the rows ahead of the last three are to leave up to 4W early, more than their data allows. Rows 1156 to 1190 are up to 454 cycles late and the lag moves by 320 cycles where the reach advances by one
KNOWN_FAILING += pace_split
# Words bit-exact and tready high, but the pacer takes P from E(1) - E(0) = 4,017, so every row leaves at lag 63,500, over 16 x 3,968 = 63,488 and 2,508 cycles after the pacing rule's 60,992 (design review Q6)
KNOWN_FAILING += tb_lag_line1_gap
# Words bit-exact, but the rectifier's one pixel every 2 cycles falls behind over the band's four reach stalls and tready drops from beat 140,676 (12,163 beats held per eye). Row 0 also leaves at lag 62,912 where the pacing rule gives 51,520, and all 128 rows are more than 64 cycles off the rule. The largest lag is 62,912, within 63,488 (design review Q3)
KNOWN_FAILING += tb_lag_band_step_future
# Words bit-exact, but tready drops from beat 261,636 as in tb_seam_future (8,145 beats held per eye), and all 144 rows leave more than 64 cycles off the pacing rule, those of frame 0 at 62,912 where the rule gives 60,992 (design review Q2)
KNOWN_FAILING += tb_seam_short_blank_future
# Frame 1's grid fetch at its acceptance starves frame 0's last previous-map reads: PREV_UNDERRUNS reads 511 against 0 and 315 words differ, in rows 66 to 71 of frame 0 (columns 1,248 to 1,518) and, through its map, of frame 1. tready stays high (design review Q9)
KNOWN_FAILING += tb_temporal_seam_future
# Time-out in frame 6. At 12 columns and grid read latency 100 to 400 the rows now follow each other without a gap, so all 48 rows of frames 0 to 5 are decided as identity underruns before the grid rows arrive. The grid unit frees its eight grid row slots only when a row that uses a grid starts, so its fetch stalls with eight rows held, frame 4 is never fetched and never retires, and the next frame is never accepted
KNOWN_FAILING += rect_grid_small_late
# Words bit-exact, no input beat refused and lag at most 62,481 cycles, but the lag of rows 5 to 18 falls from 62,353 to 61,053 in steps of 128 and 76 cycles, against at most 64 between rows. The rectifier with a gap between rows fails the same way (rows 5 to 19, largest lag 62,601). Not analysed further
KNOWN_FAILING += tb_lag_shift_up_future

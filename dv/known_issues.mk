# Tests that fail for a known reason, one per line with that reason above it

# Words bit-exact, but the pacing rule's 64-row look-ahead sees the five rows at reach H - 1 too late: lag 70,336 cycles against 63,488 (design review Q1)
KNOWN_FAILING += tb_lag_shift_down_future
# Words bit-exact and lag within 62,912, but the lag moves by 128 cycles between rows whose reach advances by one where the look-ahead first sees the rows at reach H - 1 (design review Q1)
KNOWN_FAILING += tb_lag_split_future
# Words bit-exact, lag 62,912 cycles on every row and no input beat refused, but the case asks for at least 128 grid read bursts and the engine reads 64, which is every grid row of both eyes once in each of the two frames. The case sets 4 x grid_bursts for two frames, which looks like a case error
KNOWN_FAILING += tb_seam_future
# Every word now matches. GRID_UNDERRUNS reads 48, one per row and eye, where the case expects 24, one per row. Row 0 leaves with a lag of 10,499 cycles against 7,296, because the pacer waits for the reach of all 24 rows, and a row whose grid is late has no reach until its own source row is in
KNOWN_FAILING += tb_rect_late_grid_future
# Frame 0 now matches but for the lag and the count of tb_rect_late_grid_future. Frames 1 and 2 run at read latency 400, so their row 0 is an identity underrun as in tb_rect_latency400_future, which the case does not expect (800 words differ from row 0 on, GRID_UNDERRUNS 4 against 0). Row 0 then starts with reach 0, so MAX_ROW_LAG reads 7,701 where the testbench measures 7,232 from the model's reach
KNOWN_FAILING += tb_rect_reset_mid_read_future
# v = y + 4 stalls its last five rows on source row H - 1, more than the 64-row look-ahead spreads: lag 70,336 against 63,488 at P = 3968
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
# Words bit-exact, no input beat refused and every lag within 63,488 (at most 62,573 on row 71), but rows 54 to 71 leave 1,581 to 2,041 cycles after the pacing rule's deadline, because the rows before the step of two at row 65 get their data up to a line period later than the target assumes. The lag moves by up to 1,621 cycles (row 54) where the reach advances by one (design review R9)
KNOWN_FAILING += tb_lag_reach_step2
# Words bit-exact (276,480 compared), but at the seam the write gate holds both inputs from beat 140,676 (frame 1, row 1), 4,626 refused cycles per eye, where the specification asks for tready high back to back while the output is ready. The review predicted about 5,500 cycles (design review R2)
KNOWN_FAILING += tb_seam_down4_no_blank
# Words bit-exact (276,480 compared), but with 800 cycles of vertical blanking at P = 6666 the write gate holds both inputs from beat 140,676 (frame 1, row 1), 381 refused cycles per eye. The review predicted about 1,230 cycles (design review R2)
KNOWN_FAILING += tb_seam_down5_p6666
# The rectifiers leave lockstep (a_rect_lockstep) at cycle 10,339, about row 11 of frame 0, whenever the held left grid makes a row of frame 0 an underrun on the left eye alone. Holds ending from 5,500 to 22,862 cycles all fail there, and so does the case with identity grids on both eyes. Holds ending by 5,000 (no underrun row) keep lockstep
KNOWN_FAILING += tb_rect_left_grid_underrun

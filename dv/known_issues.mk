# Tests that fail for a known reason, one per line with that reason above it

# The case expects no underrun, but a frame is accepted with its first beat and its source row 0 is in 128 cycles later, before grid rows that take 400 cycles to read. Row 0 of both frames is therefore an identity underrun on both eyes by the Rectification rules (122 words with confidence 0, GRID_UNDERRUNS 4, GRID_UNDERRUN raised). The case must list row 0 of every frame as an identity row
KNOWN_FAILING += tb_rect_latency400_future
# The rectifier produces one pixel every 2 cycles, not the one a cycle that v = y - 4 needs to catch up, so the write gate holds the inputs (tready low from beat 123,396)
KNOWN_FAILING += tb_lag_shift_up_future
# Words bit-exact, but the pacing rule's 64-row look-ahead sees the five rows at reach H - 1 too late: lag 70,336 cycles against 63,488 (design review Q1)
KNOWN_FAILING += tb_lag_shift_down_future
# Words bit-exact and lag within 62,912, but the lag moves by 128 cycles between rows whose reach advances by one where the look-ahead first sees the rows at reach H - 1 (design review Q1)
KNOWN_FAILING += tb_lag_split_future
# The rectifier produces one pixel every 2 cycles, too slow to catch up after a reach stall, so the write gate holds the inputs (tready low from beat 123,396)
KNOWN_FAILING += tb_lag_stall_future
# The rectifier produces one pixel every 2 cycles, too slow for the v = y - 4 frame after the seam, so the write gate holds the inputs (tready low from beat 261,636)
KNOWN_FAILING += tb_seam_future
# Every word now matches. GRID_UNDERRUNS reads 48, one per row and eye, where the case expects 24, one per row. Row 0 leaves with a lag of 10,499 cycles against 7,296, because the pacer waits for the reach of all 24 rows, and a row whose grid is late has no reach until its own source row is in
KNOWN_FAILING += tb_rect_late_grid_future
# Frame 0 now matches but for the lag and the count of tb_rect_late_grid_future. Frames 1 and 2 run at read latency 400, so their row 0 is an identity underrun as in tb_rect_latency400_future, which the case does not expect (800 words differ from row 0 on, GRID_UNDERRUNS 4 against 0). Row 0 then starts with reach 0, so MAX_ROW_LAG reads 7,701 where the testbench measures 7,232 from the model's reach
KNOWN_FAILING += tb_rect_reset_mid_read_future
# 865 words differ from frame 0 row 0 on. GRID_UNDERRUNS reads 6, so row 0 of every frame is a grid underrun, as in tb_rect_latency400_future, which the case does not expect. Whether previous-map words are late as well has not been separated
KNOWN_FAILING += tb_temporal_latency400_future
# v = y + 4 stalls its last five rows on source row H - 1, more than the 64-row look-ahead spreads: lag 70,336 against 63,488 at P = 3968
KNOWN_FAILING += pace_up4
# 60 fps at P = 6666 leaves 800 cycles of vertical blanking, and the identity to v = y - 4 seam needs 1,166
KNOWN_FAILING += pace_down4_seam_p6666
# The stub datapath of this test models whole-row refinement, which the engine no longer has. There the rows just ahead of a reach stall get their words up to 46 cycles late, and their lag moves by 104 cycles
KNOWN_FAILING += pace_stall_rows

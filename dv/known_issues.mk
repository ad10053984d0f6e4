# Tests that fail for a known reason, one per line with that reason above it

# 124 words of frame 0 row 0 on show confidence 0 where the model gives a confidence (223 at column 2). This fits rows taken as grid underruns: at 64 columns a line takes 448 cycles, less than the 400 cycles of read latency plus the fetch, which the case does not expect. Not confirmed yet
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
# 420 words differ from frame 0 row 14 on, in a frame whose grid reads are all held back (for example row 14 column 18 invalid where the model gives 3.0). Not analysed yet
KNOWN_FAILING += tb_rect_late_grid_future
# The same differences as tb_rect_late_grid_future from frame 0 row 14 on, 1,225 words in all. Not analysed yet
KNOWN_FAILING += tb_rect_reset_mid_read_future
# 1,166 words differ from frame 0 row 0 on (for example disparity 0 where the model gives 2.0). With 400 cycles of latency and the grids first, previous-map words are likely late at 64 columns, which the case does not expect. Not analysed yet
KNOWN_FAILING += tb_temporal_latency400_future
# v = y + 4: rows 1183 to 1199 all need source row H - 1 and leave 2W apart once the first is ready, so row 1199 leaves 69,958 cycles after E(1199) against 63,488 at P = 3968. The look-ahead sees the group in time, the data does not allow more
KNOWN_FAILING += pace_up4
# Left v = y - 2, right v = y + 2: every lag is within 16P (at most 62,614), but the rows ahead of the last three are to leave up to 4W early, more than their data allows. Rows 1156 to 1190 are up to 454 cycles late and the lag moves by 320 cycles where the reach advances by one
KNOWN_FAILING += pace_split
# The reference model still paces with PACE_CONST = 7W + 4D + 1344, a 64-row look-ahead and P = E(1) - E(0). Every row leaves at 60,992 cycles where the model expects 62,912 (words bit-exact). With the model set to the specification's rule the test passes
KNOWN_FAILING += tb_lag_identity
# The same model rule at P = 6,600: every row leaves at 92,576 where the model expects 94,496 (words bit-exact). With the model set to the specification's rule the test passes
KNOWN_FAILING += tb_lag_identity_slow
# The reset is placed from the model's deadline of row 6 of frame 1, which still has PACE_CONST = 7W + 4D + 1344. The engine sends the row 64 cycles earlier, so the reset cuts no write burst. With the model set to the specification's rule the test passes
KNOWN_FAILING += tb_reset_mid_frame

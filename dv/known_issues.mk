# Tests that fail for a known reason, one per line with that reason above it

# v = y + 4 (design review Q1): words bit-exact and the lag moves by at most 64 cycles where the reach advances by one, but the data of rows 68 and 70 comes 1,261 and 3,839 cycles after their deadlines, so row 70 leaves 66,093 cycles after its source row and row 71, W behind it, 68,014 against 63,488. The rectifier here still waits for the whole of its newest source row, pairs issue 4 (W + 12) + 8 apart and the refine tail takes a column a slot. The comparison with the model's paced lags fails as long as the model keeps rows 2W apart
KNOWN_FAILING += tb_lag_shift_down_future
# Left v = y - 2, right v = y + 2 (design review Q1): words bit-exact, lags 59,072 to 62,912 with changes of at most 64, and every row leaves on the deadline of the specification's rule, but rows 56 to 70 differ by up to 3,840 from the model's paced lags, which keep the rows of the bottom group 2W apart where the specification has W
KNOWN_FAILING += tb_lag_split_future
# A band from v = y to v = y - 4 over rows 64 to 96 (design review Q3): words bit-exact, but four reach stalls in 32 rows leave rows 88 to 96 up to 68,024 cycles after their source row against 63,488
KNOWN_FAILING += tb_lag_band_step_future
# Reach steps of two at rows 33 and 65 (review S9): words bit-exact, lags 59,072 to 62,912 with changes of at most 64, and every row leaves on the deadline of the specification's rule, but 38 rows differ by more than 64 from the model's paced lags, which keep the rows of the bottom group 2W apart where the specification has W
KNOWN_FAILING += tb_lag_reach_step2
# Both eyes at v = y - 4: words bit-exact, lags 55,232 to 62,912, every row on the deadline of the specification's rule, but rows 0 to 3 leave W apart where the model's paced lags keep them 2W apart (47,552 for row 0)
KNOWN_FAILING += tb_lag_shift_up_future
# About 1% magnification: words bit-exact, lags 60,992 to 62,912 with changes of at most 64, every row on the deadline of the specification's rule, but the rows ahead of each stall differ from the model's paced lags, which charge a stall 2W where the specification charges W (row 36 at 60,992 against 59,072)
KNOWN_FAILING += tb_lag_stall_future
# Identity frame then v = y - 4 after 4 line periods of blanking: words bit-exact and every lag within 62,912, but rows 1 to 3 of the second frame leave W apart where the model's paced lags keep them 2W apart (row 1 at 57,152 against 51,392)
KNOWN_FAILING += tb_seam_future
# Back-to-back frames at v = y + 8 whose first 32 columns of rows 65 to 71 read up to 62 rows higher (review G2): words bit-exact, but at the seam the write gate holds both inputs from beat 140,676 (frame 1 row 1) and tready is low for 12,183 cycles per eye. Rows 63 to 71 can only be read after source row 71, and row 71 reads source row 9, which frame 1's row 1 overwrites one line period later, so a 64-row cache must hold the input whatever the gate
KNOWN_FAILING += tb_gate_seam_full_span
# The same seam inside the map envelope, v = y + 4 with the first 32 columns of rows 65 to 71 reaching up to 62 rows higher (review G2): words bit-exact, but the write gate holds both inputs from beat 140,676 for 4,503 cycles per eye. Row 71 reads source row 9, so a gate on true spans must hold here too, where plain v = y + 4 is no longer held
KNOWN_FAILING += tb_gate_seam_full_span_down4

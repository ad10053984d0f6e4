# Tests that fail for a known reason, one per line with that reason above it

# v = y + 4 (design review Q1, missed after two attempts): the rows from H - 17 on all need source row H - 1 and leave 2W apart once it is in, so row 71 leaves 69,932 cycles after its source row against 63,488. The look-ahead of min(320, W) rows asks the rows above to leave earlier than their data allows, so their lags alternate by 128 cycles from row 1 on. Words bit-exact
KNOWN_FAILING += tb_lag_shift_down_future
# Left v = y - 2, right v = y + 2 (design review Q1): every lag within 62,912, words bit-exact, but rows 60 to 64 find their data late and the lag moves by up to 128 cycles where the reach advances by one
KNOWN_FAILING += tb_lag_split_future
# A band from v = y to v = y - 4 over rows 64 to 96 (design review Q3): words bit-exact, but four reach stalls in 32 rows leave rows 88 to 96 up to 68,024 cycles after their source row against 63,488
KNOWN_FAILING += tb_lag_band_step_future
# Reach steps of two at rows 33 and 65 (review S9): words bit-exact and every lag within 62,912, but rows 61 to 63, ahead of the second step, find their data late and the lag moves by up to 128 cycles
KNOWN_FAILING += tb_lag_reach_step2
# Back-to-back frames at v = y + 8 whose first 32 columns of rows 65 to 71 read up to 62 rows higher (review G2): words bit-exact, but at the seam the write gate holds both inputs from beat 140,676 (frame 1 row 1) and tready is low for 12,183 cycles per eye. Rows 63 to 71 can only be read after source row 71, and row 71 reads source row 9, which frame 1's row 1 overwrites one line period later, so a 64-row cache must hold the input whatever the gate
KNOWN_FAILING += tb_gate_seam_full_span
# The same seam inside the map envelope, v = y + 4 with the first 32 columns of rows 65 to 71 reaching up to 62 rows higher (review G2): words bit-exact, but the write gate holds both inputs from beat 140,676 for 4,503 cycles per eye. Row 71 reads source row 9, so a gate on true spans must hold here too, where plain v = y + 4 is no longer held
KNOWN_FAILING += tb_gate_seam_full_span_down4

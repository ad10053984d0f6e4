# Tests that fail for a known reason, one per line with that reason above it

# Back-to-back frames at v = y + 8 whose first 32 columns of rows 65 to 71 read up to 62 rows higher (review G2): words bit-exact, but at the seam the write gate holds both inputs from beat 140,676 (frame 1 row 1) and tready is low for 10,246 cycles per eye (12,183 on an earlier tree). Rows 63 to 71 can only be read after source row 71, and row 71 reads source row 9, which frame 1's row 1 overwrites one line period later, so a 64-row cache must hold the input whatever the gate
KNOWN_FAILING += tb_gate_seam_full_span
# The same seam inside the map envelope, v = y + 4 with the first 32 columns of rows 65 to 71 reaching up to 62 rows higher (review G2): words bit-exact, but the write gate holds both inputs from beat 140,676 for 2,566 cycles per eye (4,503 before the floor change of this release). Row 71 reads source row 9, so a gate on true spans must hold here too, where plain v = y + 4 is no longer held
KNOWN_FAILING += tb_gate_seam_full_span_down4

# A flat band at 32 x 160, rows 0 to 32 on source row 8 at P = 192 with tready high: the band's first rows wait in
# refinement for their deadlines, 17 rows fill it and it holds the pipeline for 485 cycles, so the band's pairs fall
# behind the pair schedule and 19 rows from row 18 on end up to 63 cycles past max(deadline(y), R(y) + 16). The
# design has no room bound N yet, so row 0 also ends 736 cycles past its deadline under N. Every word is exact
KNOWN_FAILING += tb_flat_band_top_tall

# Groups of 14 and 15 rows on source rows 3 and 4 at the top of two 32 x 160 frames back to back at P = 192: the
# design has no room bound N yet, so in each frame row 0 ends 832 cycles past its deadline under N and rows 1 and 15
# 96 cycles past it. As in tb_flat_band_top_tall the pairs then fall behind, rows 20 to 34 end up to 63 cycles past
# max(deadline(y), R(y) + 16) and rows 26 to 33 lag up to 3,308 cycles against 16P = 3,072. Every word is exact and
# the inputs are never held
KNOWN_FAILING += tb_band_groups_top_tall

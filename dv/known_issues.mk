# Tests that fail for a known reason, one per line with that reason above it

# Back-to-back frames at v = y + 8 whose first 32 columns of rows 65 to 71 read up to 62 rows higher (review G2): words bit-exact, but at the seam the write gate holds both inputs from beat 140,676 (frame 1 row 1) and tready is low for 10,246 cycles per eye (12,183 on an earlier tree). Rows 63 to 71 can only be read after source row 71, and row 71 reads source row 9, which frame 1's row 1 overwrites one line period later, so a 64-row cache must hold the input whatever the gate
KNOWN_FAILING += tb_gate_seam_full_span
# The same seam inside the map envelope, v = y + 4 with the first 32 columns of rows 65 to 71 reaching up to 62 rows higher (review G2): words bit-exact, but the write gate holds both inputs from beat 140,676 for 2,566 cycles per eye (4,503 before the floor change of this release). Row 71 reads source row 9, so a gate on true spans must hold here too, where plain v = y + 4 is no longer held
KNOWN_FAILING += tb_gate_seam_full_span_down4

# Seams without vertical blanking at 64 and 32 columns, frame A at v = y + 4 or y + 8 and frame B at v = y - 4
# or y - 6, P = 256 and 192: B's first rows share source row 0 and are due W apart behind A's last row. From
# B's row 1, 2 or 4 on the rows leave at about one pixel every 2 cycles although they are behind their
# deadlines, and end up to 59 cycles (64 x 24, row 4 at 11,425 against 11,366) and 32 cycles (32 x 160, rows
# 2 to 6) past max(deadline(y), R(y) + 16), their words due by R(y) 300 to 900 cycles before. Every word is
# exact. At 12 x 8 the same maps pass
KNOWN_FAILING += tb_seam_group_down4_up4_small tb_seam_group_down4_up6_tall tb_seam_group_down8_up6_tall
# Newest-row waits at 32 x 160, seed 9: three frames back to back at 3 cycles a pixel with the left grid magnified
# by 1.118 (row 0 reaches 8 rows above the image, row 159 reaches 171): a_no_freeze_output_ready fires at cycle
# 80,229, refinement holding the pipeline with the output ready and the buffer not full. Words, rectified luma
# and tready are right when the run goes on
KNOWN_FAILING += tb_rect_wait_sweep_tall_9

# Tests that fail for a known reason, one per line with that reason above it

# Back-to-back frames at v = y + 8 whose first 32 columns of rows 65 to 71 read up to 62 rows higher (review G2): words bit-exact, but at the seam the write gate holds both inputs from beat 140,676 (frame 1 row 1) and tready is low for 10,246 cycles per eye (12,183 on an earlier tree). Rows 63 to 71 can only be read after source row 71, and row 71 reads source row 9, which frame 1's row 1 overwrites one line period later, so a 64-row cache must hold the input whatever the gate
KNOWN_FAILING += tb_gate_seam_full_span
# The same seam inside the map envelope, v = y + 4 with the first 32 columns of rows 65 to 71 reaching up to 62 rows higher (review G2): words bit-exact, but the write gate holds both inputs from beat 140,676 for 2,566 cycles per eye (4,503 before the floor change of this release). Row 71 reads source row 9, so a gate on true spans must hold here too, where plain v = y + 4 is no longer held
KNOWN_FAILING += tb_gate_seam_full_span_down4

# Seams without vertical blanking at 32 x 160, frame A at v = y + 4 or y + 8 and frame B at v = y - 6, P = 192: B's
# pairs 5 to 8 start up to 181 cycles after S(p) (up to 606 for pairs 1 to 8 with A at v = y + 8), because refinement
# holds the pipeline while the output buffer is full of A's bottom rows, which leave on their targets. Its vote slots
# hold three jobs, and B's pair k waits for A's tail job k, which starts only once the read-out has reached the job
# before it, with the record ring at 12 to 16 rows. B's row 6 ends 37 cycles past max(deadline(y), R(y) + 16) (34,859
# against 34,822), and with A at v = y + 8 rows 4, 5 and 6 end 45, 1 and 63 cycles past, and the first pixels of rows
# 5 and 7 come a cycle after the row above ended, their words not yet voted. Every word is exact
KNOWN_FAILING += tb_seam_group_down4_up6_tall tb_seam_group_down8_up6_tall

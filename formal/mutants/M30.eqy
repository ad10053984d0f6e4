# M30 against the original input framer, run from the top of the tree
[gold]
read_verilog -DGSN_IMG_WIDTH=8 -DGSN_IMG_HEIGHT=4 -Irtl rtl/gsn_top_framer.v rtl/gsn_top_queue.v rtl/gsn_ram_1r1w.v formal/mutants/gsn_top_framer_proof.v
prep -flatten -top gsn_top_framer_proof
memory_map
opt_clean

[gate]
read_verilog -DGSN_IMG_WIDTH=8 -DGSN_IMG_HEIGHT=4 -Irtl build/mutant_proofs/M30/gsn_top_framer.v rtl/gsn_top_queue.v rtl/gsn_ram_1r1w.v formal/mutants/gsn_top_framer_proof.v
prep -flatten -top gsn_top_framer_proof
memory_map
opt_clean

# Only the mutated flag stays unmatched
[match *]
gold-nomatch u_framer.row_last_reg
gate-nomatch u_framer.row_last_reg

# One partition for each multi-bit net
[collect *]
join *

# Frame state in the two partitions that read the flag
# They get the gold logic of the first-cycle reset, the frame and pad modes and
# the beat decision, so that the proof sees that nothing is emitted before the
# first frame start. Each of those nets is proved equal in its own partition.
[partition *]
amend started_reg,framer_rst_n,u_framer.rst_n,u_framer.u_fifo.rst_n,u_framer.live_reg,u_framer.pad_line_reg,u_framer.pad_frame_reg,u_framer.frame_full_reg,u_framer.emit,u_framer.start_frame,u_framer.take_beat,u_framer.take,u_framer.line_short,u_framer.frame_short,u_framer.line_end,u_framer.emit_col_last,u_framer.pad_frame_end u_framer.frame_full_reg,u_framer.pad_frame_end

[strategy sat]
use sat
timeout 10

# The two partitions behind the flag need a sequential proof
[strategy sby]
use sby
engine abc pdr

# M42 against the original map DMA, run from the top of the tree
[gold]
read_verilog -DGSN_IMG_WIDTH=40 -DGSN_IMG_HEIGHT=4 -DGSN_NUM_DISP=8 -Irtl rtl/gsn_dma.v rtl/gsn_dma_read.v formal/mutants/gsn_dma_proof.v
prep -flatten -top gsn_dma_proof
memory_map
opt_clean

[gate]
read_verilog -DGSN_IMG_WIDTH=40 -DGSN_IMG_HEIGHT=4 -DGSN_NUM_DISP=8 -Irtl build/mutant_proofs/M42/gsn_dma.v rtl/gsn_dma_read.v formal/mutants/gsn_dma_proof.v
prep -flatten -top gsn_dma_proof
memory_map
opt_clean

# The raster counters, the wires taken from them, the frame's tag and
# settings, the first-cycle reset and the block decision stay unmatched, so
# that the partition behind the drop flag keeps the word order and a frame's
# map enable.
[match *]
gold-nomatch col_reg
gold-nomatch row_reg
gold-nomatch tag_reg
gold-nomatch started_reg
gold-nomatch dma_rst_n
gold-nomatch u_dma.rst_n
gold-nomatch cfg0_reg
gold-nomatch cfg1_reg
gold-nomatch u_dma.map_tag
gold-nomatch u_dma.cfg
gold-nomatch u_dma.cfg_bank0
gold-nomatch u_dma.cfg_bank1
gold-nomatch u_dma.map_enabled
gold-nomatch u_dma.map_col
gold-nomatch u_dma.map_row
gold-nomatch u_dma.word_index
gold-nomatch u_dma.frame_last
gold-nomatch frame_idle
gold-nomatch u_dma.block_first
gold-nomatch u_dma.block_last
gold-nomatch u_dma.take
gold-nomatch u_dma.drop_word
gold-nomatch u_dma.dropping_reg
gate-nomatch col_reg
gate-nomatch row_reg
gate-nomatch tag_reg
gate-nomatch started_reg
gate-nomatch dma_rst_n
gate-nomatch u_dma.rst_n
gate-nomatch cfg0_reg
gate-nomatch cfg1_reg
gate-nomatch u_dma.map_tag
gate-nomatch u_dma.cfg
gate-nomatch u_dma.cfg_bank0
gate-nomatch u_dma.cfg_bank1
gate-nomatch u_dma.map_enabled
gate-nomatch u_dma.map_col
gate-nomatch u_dma.map_row
gate-nomatch u_dma.word_index
gate-nomatch u_dma.frame_last
gate-nomatch frame_idle
gate-nomatch u_dma.block_first
gate-nomatch u_dma.block_last
gate-nomatch u_dma.take
gate-nomatch u_dma.drop_word
gate-nomatch u_dma.dropping_reg

# Most partitions are the same logic in both designs and close with the
# induction of yosys (sat strategy). The rest, the drop flag among them, go
# to PDR.
[strategy sat]
use sat
timeout 10

[strategy sby]
use sby
engine abc pdr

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

# Only the drop flag and the drop decision stay unmatched, so every other
# partition is the same logic on both sides.
[match *]
gold-nomatch u_dma.dropping_reg
gold-nomatch u_dma.drop_word
gate-nomatch u_dma.dropping_reg
gate-nomatch u_dma.drop_word

# One partition for each multi-bit net
[collect *]
join *

# Word order and frame settings in the drop partition
# A matched net would be a free input there and lose the raster order, so
# the partition gets the gold logic of the counters, the tag, the held banks
# and the block decision instead. Each of those nets is proved equal in its
# own partition.
[partition *]
amend col_reg,row_reg,tag_reg,started_reg,cfg0_reg,cfg1_reg,dma_rst_n,frame_idle,u_dma.rst_n,u_dma.map_col,u_dma.map_row,u_dma.map_tag,u_dma.cfg,u_dma.cfg_bank0,u_dma.cfg_bank1,u_dma.map_enabled,u_dma.take,u_dma.block_first,u_dma.block_last,u_dma.word_index,u_dma.frame_last u_dma.dma_drop

[strategy sat]
use sat
timeout 10

# The drop partition needs a sequential proof
[strategy sby]
use sby
engine abc pdr

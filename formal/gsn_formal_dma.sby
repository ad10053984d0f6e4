[tasks]
prove
cover
cover_read
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 52
cover: vcd off
cover_read: mode cover
cover_read: depth 24
cover_read: vcd off
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -F rtl/gsn_proof.f gsn_formal_dma.sv --top gsn_formal_dma
bmc: read_slang -F rtl/gsn_proof.f gsn_formal_dma.sv --top gsn_formal_dma
cover: read_slang -D GSN_FORMAL_READS_IDLE -F rtl/gsn_proof.f gsn_formal_dma.sv --top gsn_formal_dma
cover_read: read_slang -D GSN_FORMAL_WRITES_IDLE -F rtl/gsn_proof.f gsn_formal_dma.sv --top gsn_formal_dma
prep -top gsn_formal_dma

[files]
rtl ../rtl
gsn_formal_dma.sv

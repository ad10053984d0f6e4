[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 52
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/gsn_proof.f gsn_formal_dma.sv --top gsn_formal_dma
prep -top gsn_formal_dma

[files]
rtl ../rtl
gsn_formal_dma.sv

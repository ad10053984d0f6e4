[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 60

[engines]
smtbmc yices

[script]
read_slang -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
prep -top gsn_formal_pacer

[files]
rtl ../rtl
gsn_formal_pacer.sv

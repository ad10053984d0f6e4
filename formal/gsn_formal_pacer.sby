[tasks]
prove
cover
bmc
drain
drain_cover
full_cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 60
drain: mode prove
drain: depth 4
drain_cover: mode cover
drain_cover: depth 45
full_cover: mode cover
full_cover: depth 56

[engines]
smtbmc yices

[script]
prove: read_slang -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
cover: read_slang -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
bmc: read_slang -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
drain: read_slang -D GSN_FORMAL_DRAIN -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
drain_cover: read_slang -D GSN_FORMAL_DRAIN -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
full_cover: read_slang -D GSN_FORMAL_FULL -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
prep -top gsn_formal_pacer

[files]
rtl ../rtl
gsn_formal_pacer.sv

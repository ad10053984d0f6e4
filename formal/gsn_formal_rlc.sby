[tasks]
prove
prove4
cover
bmc

[options]
prove: mode prove
prove: depth 4
prove4: mode prove
prove4: depth 4
cover: mode cover
cover: depth 60
bmc: mode bmc
bmc: depth 40

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -F rtl/gsn_proof.f gsn_formal_rlc.sv --top gsn_formal_rlc
prove4: read_slang -F rtl/gsn_proof.f gsn_formal_rlc.sv --top gsn_formal_rlc -G RUNS=4
cover: read_slang -F rtl/gsn_proof.f gsn_formal_rlc.sv --top gsn_formal_rlc -G RUNS=4
bmc: read_slang -F rtl/gsn_proof.f gsn_formal_rlc.sv --top gsn_formal_rlc -G RUNS=4
prep -top gsn_formal_rlc

[files]
rtl ../rtl
gsn_formal_rlc.sv

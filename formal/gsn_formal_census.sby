[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 112
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/gsn_proof.f gsn_formal_census.sv --top gsn_formal_census
prep -top gsn_formal_census

[files]
rtl ../rtl
gsn_formal_census.sv

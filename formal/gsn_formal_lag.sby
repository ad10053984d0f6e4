[tasks]
target
cover

[options]
target: mode prove
target: depth 1
cover: mode cover
cover: depth 40

[engines]
target: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -F rtl/gsn_proof.f gsn_formal_lag.sv --top gsn_formal_lag --blackboxed-module gsn_top_pairs
cutpoint -blackbox
prep -top gsn_formal_lag
flatten
cutpoint gsn_formal_lag/u_target.low_product_reg gsn_formal_lag/u_target.high_product_reg

[files]
rtl ../rtl
gsn_formal_lag.sv

[tasks]
timing
word
skew
cover
bmc

[options]
timing: mode prove
word: mode prove
word: depth 4
skew: mode prove
skew: depth 4
cover: mode cover
cover: depth 52
cover: vcd off
bmc: mode bmc
bmc: depth 64

[engines]
timing: abc pdr
word: smtbmc yices
skew: smtbmc yices
cover: smtbmc bitwuzla
bmc: abc bmc3

[script]
timing: read_slang -DGSN_FORMAL_AGG_TIMING -F rtl/gsn_proof.f gsn_formal_agg.sv --top gsn_formal_agg
word: read_slang -DGSN_FORMAL_AGG_WORD -F rtl/gsn_proof.f gsn_formal_agg.sv --top gsn_formal_agg
skew: read_slang -DGSN_FORMAL_AGG_SKEW -F rtl/gsn_proof.f gsn_formal_agg.sv --top gsn_formal_agg
cover: read_slang -F rtl/gsn_proof.f gsn_formal_agg.sv --top gsn_formal_agg
bmc: read_slang -DGSN_FORMAL_AGG_TIMING -DGSN_FORMAL_AGG_WORD -DGSN_FORMAL_AGG_SKEW -F rtl/gsn_proof.f gsn_formal_agg.sv --top gsn_formal_agg
prep -top gsn_formal_agg

[files]
rtl ../rtl
gsn_formal_agg.sv

[tasks]
prove
cover
bmc
drain_entry
drain_words
drain_lead
drain_wait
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
drain_entry: mode prove
drain_entry: depth 1
drain_words: mode prove
drain_words: depth 1
drain_lead: mode prove
drain_lead: depth 1
drain_wait: mode prove
drain_wait: depth 1
drain: mode prove
drain: depth 1
drain_cover: mode cover
drain_cover: depth 45
full_cover: mode cover
full_cover: depth 56

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices
drain_entry: smtbmc bitwuzla
drain_words: smtbmc bitwuzla
drain_lead: smtbmc bitwuzla
drain_wait: smtbmc bitwuzla
drain: smtbmc bitwuzla
drain_cover: smtbmc yices
full_cover: smtbmc yices

[script]
prove: read_slang -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
cover: read_slang -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
bmc: read_slang -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
drain_entry: read_slang -D GSN_FORMAL_DRAIN -D GSN_FORMAL_ENTRY -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
drain_words: read_slang -D GSN_FORMAL_DRAIN -D GSN_FORMAL_WORDS -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
drain_lead: read_slang -D GSN_FORMAL_DRAIN -D GSN_FORMAL_LEAD -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
drain_wait: read_slang -D GSN_FORMAL_DRAIN -D GSN_FORMAL_WAIT -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
drain: read_slang -D GSN_FORMAL_DRAIN -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
drain_cover: read_slang -D GSN_FORMAL_DRAIN -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
full_cover: read_slang -D GSN_FORMAL_FULL -F rtl/gsn_proof.f gsn_formal_pacer.sv --top gsn_formal_pacer
prep -top gsn_formal_pacer

[files]
rtl ../rtl
gsn_formal_pacer.sv

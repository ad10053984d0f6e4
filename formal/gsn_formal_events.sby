[tasks]
prove
framer
cover
framer_cover
bmc

[options]
prove: mode prove
prove: depth 2
framer: mode prove
framer: depth 2
cover: mode cover
cover: depth 24
framer_cover: mode cover
framer_cover: depth 40
bmc: mode bmc
bmc: depth 20

[engines]
prove: smtbmc bitwuzla
framer: smtbmc bitwuzla
cover: smtbmc yices
framer_cover: smtbmc yices
bmc: smtbmc yices

[script]
prove: read_slang -F rtl/gsn_proof.f gsn_formal_events.sv --top gsn_formal_events
cover: read_slang -F rtl/gsn_proof.f gsn_formal_events.sv --top gsn_formal_events
bmc: read_slang -F rtl/gsn_proof.f gsn_formal_events.sv --top gsn_formal_events
framer: read_slang -F rtl/gsn_proof.f gsn_formal_framer.sv --top gsn_formal_framer
framer_cover: read_slang -F rtl/gsn_proof.f gsn_formal_framer.sv --top gsn_formal_framer
prove: prep -top gsn_formal_events
cover: prep -top gsn_formal_events
bmc: prep -top gsn_formal_events
framer: prep -top gsn_formal_framer
framer_cover: prep -top gsn_formal_framer
flatten

[files]
rtl ../rtl
gsn_formal_events.sv
gsn_formal_framer.sv

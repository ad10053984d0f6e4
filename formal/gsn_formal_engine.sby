[tasks]
ports
source
deadline
cover

[options]
ports: mode prove
ports: depth 4
source: mode prove
source: depth 4
deadline: mode prove
deadline: depth 4
cover: mode cover
cover: depth 27
cover: vcd off

[engines]
ports: smtbmc bitwuzla
source: smtbmc bitwuzla
deadline: smtbmc bitwuzla
cover: smtbmc yices

[script]
ports: read_slang -D GSN_FORMAL_PORTS -F rtl/gsn_proof.f gsn_formal_engine.sv --top gsn_formal_engine --blackboxed-module gsn_top_pairs --blackboxed-module gsn_rect --blackboxed-module gsn_census --blackboxed-module gsn_cost --blackboxed-module gsn_agg --blackboxed-module gsn_select --blackboxed-module gsn_lrc --blackboxed-module gsn_refine --blackboxed-module gsn_dma
source: read_slang -D GSN_FORMAL_SOURCE -F rtl/gsn_proof.f gsn_formal_engine.sv --top gsn_formal_engine --blackboxed-module gsn_rect --blackboxed-module gsn_census --blackboxed-module gsn_cost --blackboxed-module gsn_agg --blackboxed-module gsn_select --blackboxed-module gsn_lrc --blackboxed-module gsn_refine --blackboxed-module gsn_top_target --blackboxed-module gsn_dma
deadline: read_slang -D GSN_FORMAL_DEADLINE -F rtl/gsn_proof.f gsn_formal_engine.sv --top gsn_formal_engine --blackboxed-module gsn_rect --blackboxed-module gsn_census --blackboxed-module gsn_cost --blackboxed-module gsn_agg --blackboxed-module gsn_select --blackboxed-module gsn_lrc --blackboxed-module gsn_refine --blackboxed-module gsn_top_target --blackboxed-module gsn_dma
cover: read_slang -F rtl/gsn_proof.f gsn_formal_engine.sv --top gsn_formal_engine --blackboxed-module gsn_rect --blackboxed-module gsn_census --blackboxed-module gsn_cost --blackboxed-module gsn_agg --blackboxed-module gsn_select --blackboxed-module gsn_lrc --blackboxed-module gsn_refine --blackboxed-module gsn_top_target --blackboxed-module gsn_dma
cutpoint -blackbox
prep -top gsn_formal_engine
ports: flatten
ports: cutpoint gsn_formal_engine/u_top.u_target.target_reg gsn_formal_engine/u_top.u_target.cap_reg gsn_formal_engine/u_top.u_target.gap_reg gsn_formal_engine/u_top.u_target.event_next_reg
source: flatten
cover: flatten

[files]
rtl ../rtl
gsn_formal_engine.sv

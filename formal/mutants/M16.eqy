# M16 against the original path recurrence, run from the top of the tree
[gold]
read_verilog -DGSN_NUM_DISP=8 -Irtl rtl/gsn_agg_path.v formal/mutants/gsn_agg_path_proof.v
prep -flatten -top gsn_agg_path_proof
memory_map
opt_clean

[gate]
read_verilog -DGSN_NUM_DISP=8 -Irtl build/mutant_proofs/M16/gsn_agg_path.v formal/mutants/gsn_agg_path_proof.v
prep -flatten -top gsn_agg_path_proof
memory_map
opt_clean

# Only the ports are matched, so the load filter and the whole pipeline sit
# inside every partition.
[match *]
gold-nomatch u_path.*
gold-nomatch load*
gate-nomatch u_path.*
gate-nomatch load*

[strategy sby]
use sby
engine abc pdr

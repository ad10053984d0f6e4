# M28 against the original row sequencer, run from the top of the tree
[gold]
read_verilog -DGSN_IMG_HEIGHT=8 -Irtl rtl/gsn_top_seq.v formal/mutants/gsn_top_seq_proof.v
prep -flatten -top gsn_top_seq_proof
memory_map
opt_clean

[gate]
read_verilog -DGSN_IMG_HEIGHT=8 -Irtl build/mutant_proofs/M28/gsn_top_seq.v formal/mutants/gsn_top_seq_proof.v
prep -flatten -top gsn_top_seq_proof
memory_map
opt_clean

[strategy sby]
use sby
engine abc pdr

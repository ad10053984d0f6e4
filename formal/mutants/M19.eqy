# M19 against the original selection unit, run from the top of the tree
[gold]
read_verilog -DGSN_IMG_WIDTH=12 -DGSN_IMG_HEIGHT=8 -DGSN_NUM_DISP=8 -Irtl rtl/gsn_select_merge.v rtl/gsn_select.v formal/mutants/gsn_select_proof.v
prep -flatten -top gsn_select_proof
memory_map
opt_clean

[gate]
read_verilog -DGSN_IMG_WIDTH=12 -DGSN_IMG_HEIGHT=8 -DGSN_NUM_DISP=8 -Irtl rtl/gsn_select_merge.v build/mutant_proofs/M19/gsn_select.v formal/mutants/gsn_select_proof.v
prep -flatten -top gsn_select_proof
memory_map
opt_clean

# The slot timing, the score registers and the wires read from them stay
# unmatched. A matched net becomes a free input of the partitions behind it, so
# a matched timing bit would lose the cadence, and a matched score wire would
# have to agree even where the fit stage does not sample it.
[match *]
gold-nomatch strobe*
gold-nomatch u_select.*strobe*
gold-nomatch u_select.score_*
gold-nomatch u_select.rise
gold-nomatch u_select.subpix_en
gold-nomatch u_select.uniqueness
gate-nomatch strobe*
gate-nomatch u_select.*strobe*
gate-nomatch u_select.score_*
gate-nomatch u_select.rise
gate-nomatch u_select.subpix_en
gate-nomatch u_select.uniqueness

[strategy sby]
use sby
engine abc pdr

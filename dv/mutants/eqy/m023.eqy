# m023: shadow_q leaves reset all ones, but every build loads it in the cycle
# that sets shadow_valid_q, before a swap reads it. Flops start at their reset values,
# and the reduced build keeps the number of partitions small.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/egress/aln_reach.sv --top aln_reach
prep -top aln_reach
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/egress/aln_reach.sv --top aln_reach
prep -top aln_reach
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch shadow_valid_q
gold-nomatch shadow_q
gold-nomatch shadow_reachable_q
gate-nomatch shadow_valid_q
gate-nomatch shadow_q
gate-nomatch shadow_reachable_q

[strategy sby]
use sby
depth 4
engine abc pdr

[partition *]
amend active_q
amend dst_link_mask_o
amend active_reachable_q
amend dst_reachable_o

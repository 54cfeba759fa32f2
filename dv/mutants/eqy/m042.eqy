# m042: turn_choice_q leaves reset all ones, but it is reloaded every cycle
# and read only by turn_open, which also needs a turn-back cell waiting, and
# the turn-back count resets to 0. Flops start at their reset values, and the
# reduced build keeps the partitions small.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/rtl/lib/aln_ffs.sv @ROOT@/rtl/lib/aln_rr_arb.sv @ROOT@/rtl/ingress/aln_spray_rank.sv @ROOT@/rtl/ingress/aln_spray_pick.sv @ROOT@/rtl/ingress/aln_spray_choose.sv @ROOT@/rtl/ingress/aln_spray.sv --top aln_spray
prep -top aln_spray
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/rtl/lib/aln_ffs.sv @GATE@/rtl/lib/aln_rr_arb.sv @GATE@/rtl/ingress/aln_spray_rank.sv @GATE@/rtl/ingress/aln_spray_pick.sv @GATE@/rtl/ingress/aln_spray_choose.sv @GATE@/rtl/ingress/aln_spray.sv --top aln_spray
prep -top aln_spray
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch turn_choice_q
gold-nomatch turn_mask_q
gold-nomatch turn_count_q
gold-nomatch turn_age_q
gate-nomatch turn_choice_q
gate-nomatch turn_mask_q
gate-nomatch turn_count_q
gate-nomatch turn_age_q

[strategy sby]
use sby
depth 4
engine abc pdr

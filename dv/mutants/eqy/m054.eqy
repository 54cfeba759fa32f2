# m054: the answer op is built with its valid bit cleared, but seen_q takes
# its valid from seen_keep in the same assignment, so the constant is never
# stored. seen_in is left unmatched because its valid bit differs.
#
# The RAMs are the behavioural wrapper mapped to flops that start at zero,
# not the black box of the other audit proofs: read_slang gives that black
# box the width of one instance and cuts the others' ports to it. Every RAM
# word is read under a valid flop that resets to 0, so the start value does
# not matter. The bits of each net are joined into one partition, which
# keeps the count near 140 instead of several thousand.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/egress/aln_csched_pkg.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/rtl/lib/aln_ram_1r1w.sv @ROOT@/rtl/egress/aln_csched_audit.sv --top aln_csched_audit
prep -top aln_csched_audit
flatten
memory_map
opt_clean
setundef -zero -init
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/egress/aln_csched_pkg.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/rtl/lib/aln_ram_1r1w.sv @GATE@/rtl/egress/aln_csched_audit.sv --top aln_csched_audit
prep -top aln_csched_audit
flatten
memory_map
opt_clean
setundef -zero -init
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch seen_in
gate-nomatch seen_in

[collect *]
join *

[strategy sat]
use sat
depth 2

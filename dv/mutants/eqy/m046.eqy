# m046: voq_5_q leaves reset all ones. Every use of it is gated by valid_5_q,
# which resets to 0, or is a qualified output, and it is reloaded in the first
# cycle after reset.
# The proof runs the stage as the VOQ unit sees it, with flops starting at
# their reset values, on the reduced build.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/ingress/aln_voq_pkg.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/rtl/lib/aln_ffs.sv @ROOT@/rtl/lib/aln_rr_arb.sv @ROOT@/rtl/ingress/aln_voq_cells.sv @ROOT@/rtl/ingress/aln_voq_issue.sv @ROOT@/dv/mutants/eqy/aln_eqy_voq_issue_env.sv --top aln_eqy_voq_issue_env
prep -top aln_eqy_voq_issue_env
flatten
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/ingress/aln_voq_pkg.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/rtl/lib/aln_ffs.sv @GATE@/rtl/lib/aln_rr_arb.sv @GATE@/rtl/ingress/aln_voq_cells.sv @GATE@/rtl/ingress/aln_voq_issue.sv @GATE@/dv/mutants/eqy/aln_eqy_voq_issue_env.sv --top aln_eqy_voq_issue_env
prep -top aln_eqy_voq_issue_env
flatten
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch u_issue.card_5
gate-nomatch u_issue.card_5
gold-nomatch u_issue.context_5
gate-nomatch u_issue.context_5
gold-nomatch alloc_raw
gate-nomatch alloc_raw
gold-nomatch pending_set_voq_raw
gate-nomatch pending_set_voq_raw
gold-nomatch reserve_context_raw
gate-nomatch reserve_context_raw
gold-nomatch reserve_cells_raw
gate-nomatch reserve_cells_raw
gold-nomatch pending_voq
gate-nomatch pending_voq
gold-nomatch u_issue.alloc_o
gate-nomatch u_issue.alloc_o
gold-nomatch u_issue.pending_set_voq_o
gate-nomatch u_issue.pending_set_voq_o
gold-nomatch u_issue.reserve_context_o
gate-nomatch u_issue.reserve_context_o
gold-nomatch u_issue.reserve_cells_o
gate-nomatch u_issue.reserve_cells_o
gold-nomatch u_issue.pending_voq_o
gate-nomatch u_issue.pending_voq_o
gold-nomatch u_issue.pending_i
gate-nomatch u_issue.pending_i
gold-nomatch u_issue.voq_5_q
gold-nomatch u_issue.valid_5_q
gate-nomatch u_issue.voq_5_q
gate-nomatch u_issue.valid_5_q

[strategy sby]
use sby
depth 4
engine abc pdr

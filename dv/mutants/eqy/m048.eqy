# m048: head_cells_5_q leaves reset all ones. It only feeds worst_cells_5,
# which is used under commit or reserve_valid_q, both 0 until a valid
# candidate reaches stage 5, and it is reloaded in the first cycle after reset.
# The proof runs the stage as the VOQ unit sees it, on the reduced build, with
# flops starting at their reset values and the command FIFO's slots at zero.
# Nothing inside the stage is matched, so each output is proved over its
# whole cone, and the outputs of stages 5 and 6 share one partition with the
# commit and reservation valids that qualify them.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/ingress/aln_voq_pkg.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/rtl/lib/aln_ffs.sv @ROOT@/rtl/lib/aln_rr_arb.sv @ROOT@/rtl/ingress/aln_voq_cells.sv @ROOT@/rtl/ingress/aln_voq_issue.sv @ROOT@/dv/mutants/eqy/aln_eqy_voq_issue_env.sv --top aln_eqy_voq_issue_env
prep -top aln_eqy_voq_issue_env
flatten
memory_map
opt_clean
dffinit -ff $adff Q ARST_VALUE
setundef -zero -init

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/ingress/aln_voq_pkg.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/rtl/lib/aln_ffs.sv @GATE@/rtl/lib/aln_rr_arb.sv @GATE@/rtl/ingress/aln_voq_cells.sv @GATE@/rtl/ingress/aln_voq_issue.sv @GATE@/dv/mutants/eqy/aln_eqy_voq_issue_env.sv --top aln_eqy_voq_issue_env
prep -top aln_eqy_voq_issue_env
flatten
memory_map
opt_clean
dffinit -ff $adff Q ARST_VALUE
setundef -zero -init

[match *]
gold-nomatch u_issue.*
gate-nomatch u_issue.*
gold-nomatch pending_voq
gate-nomatch pending_voq
gold-nomatch alloc_raw
gate-nomatch alloc_raw
gold-nomatch pending_set_voq_raw
gate-nomatch pending_set_voq_raw
gold-nomatch reserve_context_raw
gate-nomatch reserve_context_raw
gold-nomatch reserve_cells_raw
gate-nomatch reserve_cells_raw

[partition *]
merge pending_set_o alloc_valid_o
merge pending_set_o alloc_o
merge pending_set_o pending_set_voq_o
merge pending_set_o tm_dequeue_valid_o
merge pending_set_o tm_dequeue_o
merge pending_set_o reserve_valid_o
merge pending_set_o reserve_context_o
merge pending_set_o reserve_cells_o

[strategy sby]
use sby
depth 4
engine abc pdr

# m016: ack_timer_run_q leaves reset set. The link manager leaves reset in
# DOWN, where reset_sequence_i is high, so the clearing branch loads 0 in the
# first cycle, and ack_expired is not used in that branch. The proof runs the
# receiver under that guarantee, with flops starting at their reset values.
[gold]
read_slang @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/link/aln_lrx_seq.sv @ROOT@/dv/mutants/eqy/aln_eqy_lrx_seq_env.sv --top aln_eqy_lrx_seq_env
prep -top aln_eqy_lrx_seq_env
flatten
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/link/aln_lrx_seq.sv @GATE@/dv/mutants/eqy/aln_eqy_lrx_seq_env.sv --top aln_eqy_lrx_seq_env
prep -top aln_eqy_lrx_seq_env
flatten
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch u_seq.reset_sequence_i
gate-nomatch u_seq.reset_sequence_i
gold-nomatch u_seq.ack_expired
gate-nomatch u_seq.ack_expired
gold-nomatch u_seq.ack_timer_run_q
gold-nomatch u_seq.ack_timer_q
gold-nomatch fresh_q
gate-nomatch u_seq.ack_timer_run_q
gate-nomatch u_seq.ack_timer_q
gate-nomatch fresh_q

[strategy sby]
use sby
depth 4
engine abc pdr

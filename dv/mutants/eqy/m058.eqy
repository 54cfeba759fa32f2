# m058: count_valid_q leaves reset set, so the first cycle after reset holds
# a count for context 0 of card 0. It is never written, because the write
# also needs the card adopted, which no card is before a credit cell has
# been applied. The proof runs the unit with that guarantee, flops starting
# at their reset values and the RAM arrays as black boxes behind their enables.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/ingress/aln_voq_pkg.sv @ROOT@/dv/mutants/eqy/aln_eqy_ram_core.sv @ROOT@/dv/mutants/eqy/aln_ram_1r1w.sv @ROOT@/rtl/ingress/aln_voq_report.sv @ROOT@/dv/mutants/eqy/aln_eqy_voq_report_env.sv --top aln_eqy_voq_report_env
prep -top aln_eqy_voq_report_env
flatten
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/ingress/aln_voq_pkg.sv @GATE@/dv/mutants/eqy/aln_eqy_ram_core.sv @GATE@/dv/mutants/eqy/aln_ram_1r1w.sv @GATE@/rtl/ingress/aln_voq_report.sv @GATE@/dv/mutants/eqy/aln_eqy_voq_report_env.sv --top aln_eqy_voq_report_env
prep -top aln_eqy_voq_report_env
flatten
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch fresh_q
gate-nomatch fresh_q
gold-nomatch adopted
gate-nomatch adopted
gold-nomatch u_report.adopted_i
gate-nomatch u_report.adopted_i
gold-nomatch u_report.count_valid_q
gate-nomatch u_report.count_valid_q

[strategy sby]
use sby
depth 4
engine abc pdr

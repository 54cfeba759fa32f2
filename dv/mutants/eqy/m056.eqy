# m056: count_bytes_q leaves reset all ones. It only reaches the tables
# through a write, which needs count_valid_q, and that resets to 0 while
# count_bytes_q is reloaded in the first cycle. The stale sum also reaches
# last_q, which is only read after a write. Flops start at their reset
# values and the RAM arrays are black boxes behind their enables, with the
# write enable merged into the partition of the write address and data.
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
gold-nomatch u_report.count_bytes_q
gate-nomatch u_report.count_bytes_q
gold-nomatch u_report.count_valid_q
gate-nomatch u_report.count_valid_q
gold-nomatch u_report.written
gate-nomatch u_report.written
gold-nomatch u_report.base
gate-nomatch u_report.base
gold-nomatch u_report.last_q
gate-nomatch u_report.last_q
gold-nomatch u_report.last_valid_q
gate-nomatch u_report.last_valid_q
gold-nomatch u_report.u_counts.wr_data_i
gate-nomatch u_report.u_counts.wr_data_i
gold-nomatch u_report.u_copy.wr_data_i
gate-nomatch u_report.u_copy.wr_data_i

[partition *]
merge u_report.write u_report.u_counts.wr_en_i
merge u_report.write u_report.u_counts.write_data
merge u_report.write u_report.u_counts.write_address
merge u_report.write u_report.u_copy.wr_en_i
merge u_report.write u_report.u_copy.write_data
merge u_report.write u_report.u_copy.write_address

[strategy sby]
use sby
depth 4
engine abc pdr

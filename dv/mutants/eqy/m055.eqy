# m055: a report op enters the queue with its answer flag set. Every reader
# of the flag (the E taken at S1, the late check and the S2 decision) tests
# is_report first, so the flag of a report is never used. The ops, the
# report queue and the S1 and S2 stages are left unmatched, and the queue's
# slots start at zero, since only written slots are ever read. The RAM array
# is a black box behind its enables, with the write enable merged into the
# partition of the write address and data.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/egress/aln_csched_pkg.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/dv/mutants/eqy/aln_eqy_ram_core.sv @ROOT@/dv/mutants/eqy/aln_ram_1r1w.sv @ROOT@/rtl/egress/aln_csched_audit.sv --top aln_csched_audit
prep -top aln_csched_audit
flatten
memory_map
opt_clean
setundef -zero -init
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/egress/aln_csched_pkg.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/dv/mutants/eqy/aln_eqy_ram_core.sv @GATE@/dv/mutants/eqy/aln_ram_1r1w.sv @GATE@/rtl/egress/aln_csched_audit.sv --top aln_csched_audit
prep -top aln_csched_audit
flatten
memory_map
opt_clean
setundef -zero -init
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch u_reports.*
gate-nomatch u_reports.*
gold-nomatch report_in
gate-nomatch report_in
gold-nomatch report_head
gate-nomatch report_head
gold-nomatch pick
gate-nomatch pick
gold-nomatch s1_q
gate-nomatch s1_q
gold-nomatch s2_q
gate-nomatch s2_q

[partition *]
merge write_valid u_rows.wr_en_i
merge write_valid u_rows.write_data
merge write_valid u_rows.write_address

[strategy sby]
use sby
depth 4
engine abc pdr

# m054: the answer op is built with its valid bit cleared, but seen_q takes
# its valid from seen_keep in the same assignment, so the constant is never
# stored. seen_in is left unmatched because its valid bit differs. The RAM
# array is a black box behind its enables, as in m055.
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
gold-nomatch seen_in
gate-nomatch seen_in

[partition *]
merge write_valid u_rows.wr_en_i
merge write_valid u_rows.write_data
merge write_valid u_rows.write_address

[strategy sby]
use sby
depth 4
engine abc pdr

# m087: the quantum mask is all ones instead of the low q bits, so each
# quantum count of the entry trigger becomes ceil(need / 2^q) + 2^(24-q) - 1
# (need - 1 modulo 2^24 at q = 0). That map is one-to-one and applied to both
# sides of the only comparison that reads the counts, so the trigger is the
# same. The difference is combinational, so only the mask and the counts are
# left unmatched and the partition of the trigger is proved for every need,
# sent need and quantum size. The bank runs on the reduced build with its RAM
# arrays as black boxes. The wide buses of the state entry, the table rows and
# the picker are merged into a few partitions, because one partition per bit
# made over a thousand runs of a second each.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/ingress/aln_voq_pkg.sv @ROOT@/dv/mutants/eqy/aln_eqy_ram_core.sv @ROOT@/dv/mutants/eqy/aln_ram_1r1w.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/rtl/lib/aln_ffs.sv @ROOT@/rtl/lib/aln_rr_arb.sv @ROOT@/rtl/ingress/aln_voq_dirty.sv @ROOT@/rtl/ingress/aln_voq_decide.sv --top aln_voq_decide
prep -top aln_voq_decide
flatten
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/ingress/aln_voq_pkg.sv @GATE@/dv/mutants/eqy/aln_eqy_ram_core.sv @GATE@/dv/mutants/eqy/aln_ram_1r1w.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/rtl/lib/aln_ffs.sv @GATE@/rtl/lib/aln_rr_arb.sv @GATE@/rtl/ingress/aln_voq_dirty.sv @GATE@/rtl/ingress/aln_voq_decide.sv --top aln_voq_decide
prep -top aln_voq_decide
flatten
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch quantum_mask_3
gate-nomatch quantum_mask_3
gold-nomatch need_round_3
gate-nomatch need_round_3
gold-nomatch sent_round_3
gate-nomatch sent_round_3
gold-nomatch need_quanta_3
gate-nomatch need_quanta_3
gold-nomatch sent_quanta_3
gate-nomatch sent_quanta_3

[partition *]
merge state_item u_state_fifo.in_data_i
merge state_item u_state_fifo.out_data_o
merge u_state_table.rd_data_o state_written
merge u_state_table.rd_data_o issue_written
merge u_state_table.rd_data_o issue_entry_o
merge u_state_table.rd_data_o returned_bytes_o
merge decided_q gather_q
merge pick_voq u_dirty.upper_row
merge pick_voq u_dirty.u_any_ffs.vec_i
merge pick_voq u_dirty.force_row
merge pick_voq u_dirty.mark_voq_i
merge pick_voq u_dirty.exclude_voq_i
merge pick_voq mark_local
merge pick_voq ready_voq_o
merge pick_voq pending_voq_o

[strategy sby]
use sby
depth 4
engine abc pdr

# m050: a card's spacing flag is set instead of cleared when its cell is read
# out. The read also loads the card into the cell build register, and the
# flag is cleared for that card when the cell moves on to the cell register,
# so the flags differ only while the card sits in the build register, where
# its flush request is masked anyway. The flags are unmatched with the build
# register and the flush that loads it, so that the proof sees which card is
# being built. The env's report_read is the flush net too, so it is
# unmatched as well. Left matched, it was where eqy cut the flush, and the
# proof failed on a free read that replaced a cell still waiting in the
# build register, which the packer never does. The grant, its card and the
# build move stay matched, because the flags agree outside the build
# register whatever values they take. The packer runs on the reduced build in
# aln_eqy_voq_state_env.sv, with flops starting at their reset values. Its
# position RAMs are the RTL model, because they only feed words 1 to 15 of
# the cell, which the env leaves out, and a black box would make the flush a
# free input at its read enable. The RAMs, the data of the intake queues and
# the aliases of the ports are unmatched to keep the partitions few, and the
# nets of the intake queues share one partition to save sby runs.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/ingress/aln_voq_pkg.sv @ROOT@/rtl/lib/aln_ram_1r1w.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/rtl/lib/aln_ffs.sv @ROOT@/rtl/lib/aln_rr_arb.sv @ROOT@/rtl/ingress/aln_voq_state.sv @ROOT@/dv/mutants/eqy/aln_eqy_voq_state_env.sv --top aln_eqy_voq_state_env
prep -top aln_eqy_voq_state_env
flatten
memory_map
opt_clean
dffinit -ff $adff Q ARST_VALUE
setundef -zero -init

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/ingress/aln_voq_pkg.sv @GATE@/rtl/lib/aln_ram_1r1w.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/rtl/lib/aln_ffs.sv @GATE@/rtl/lib/aln_rr_arb.sv @GATE@/rtl/ingress/aln_voq_state.sv @GATE@/dv/mutants/eqy/aln_eqy_voq_state_env.sv --top aln_eqy_voq_state_env
prep -top aln_eqy_voq_state_env
flatten
memory_map
opt_clean
dffinit -ff $adff Q ARST_VALUE
setundef -zero -init

[match *]
gold-nomatch u_state.spaced_q
gate-nomatch u_state.spaced_q
gold-nomatch u_state.build_valid_q
gate-nomatch u_state.build_valid_q
gold-nomatch u_state.build_card_q
gate-nomatch u_state.build_card_q
gold-nomatch u_state.flush
gate-nomatch u_state.flush
gold-nomatch report_read
gate-nomatch report_read
gold-nomatch item
gate-nomatch item
gold-nomatch u_state.item*
gate-nomatch u_state.item*
gold-nomatch /u_state\.[a-z_]+_i/
gate-nomatch /u_state\.[a-z_]+_i/
gold-nomatch /u_state\.[a-z_]+_o/
gate-nomatch /u_state\.[a-z_]+_o/
gold-nomatch u_state.u_flush_arb.*
gate-nomatch u_state.u_flush_arb.*
gold-nomatch u_state.g_intake.*.u_intake.in_data_i
gate-nomatch u_state.g_intake.*.u_intake.in_data_i
gold-nomatch u_state.g_intake.*.u_intake.out_data_o
gate-nomatch u_state.g_intake.*.u_intake.out_data_o
gold-nomatch u_state.g_ram.*
gate-nomatch u_state.g_ram.*
gold-nomatch u_state.ram_data
gate-nomatch u_state.ram_data
gold-nomatch u_state.header
gate-nomatch u_state.header
gold-nomatch u_state.flags
gate-nomatch u_state.flags
gold-nomatch u_state.built_cell
gate-nomatch u_state.built_cell
gold-nomatch u_state.cell_o
gate-nomatch u_state.cell_o
gold-nomatch packed_cell
gate-nomatch packed_cell

[partition *]
merge cell_valid_o cell_header_o
merge u_state.select_q u_state.select
merge u_state.g_intake*

[strategy sby]
use sby
depth 4
engine abc pdr

# m083: expired_q leaves reset all ones. A flag only counts together with a
# waiting entry, every count resets to 0, and the flags are recomputed from
# the counts in the first cycle, so the set flags are never read. The counts
# are unmatched with the flags, so that their reset value is known where the
# flags are read. The packer runs on the reduced build in
# aln_eqy_voq_state_env.sv, with flops starting at their reset values and the
# position RAMs as black boxes behind their enables. The aliases of the RAM
# ports, of the packer's ports and of the intake data are unmatched to keep
# the partitions few. Merging the write pins of the sixteen RAMs into one
# partition gave a proof that PDR had not finished after four minutes.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/ingress/aln_voq_pkg.sv @ROOT@/dv/mutants/eqy/aln_eqy_ram_core.sv @ROOT@/dv/mutants/eqy/aln_ram_1r1w.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/rtl/lib/aln_ffs.sv @ROOT@/rtl/lib/aln_rr_arb.sv @ROOT@/rtl/ingress/aln_voq_state.sv @ROOT@/dv/mutants/eqy/aln_eqy_voq_state_env.sv --top aln_eqy_voq_state_env
prep -top aln_eqy_voq_state_env
flatten
memory_map
opt_clean
dffinit -ff $adff Q ARST_VALUE
setundef -zero -init

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/ingress/aln_voq_pkg.sv @GATE@/dv/mutants/eqy/aln_eqy_ram_core.sv @GATE@/dv/mutants/eqy/aln_ram_1r1w.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/rtl/lib/aln_ffs.sv @GATE@/rtl/lib/aln_rr_arb.sv @GATE@/rtl/ingress/aln_voq_state.sv @GATE@/dv/mutants/eqy/aln_eqy_voq_state_env.sv --top aln_eqy_voq_state_env
prep -top aln_eqy_voq_state_env
flatten
memory_map
opt_clean
dffinit -ff $adff Q ARST_VALUE
setundef -zero -init

[match *]
gold-nomatch u_state.expired_q
gate-nomatch u_state.expired_q
gold-nomatch u_state.count_q
gate-nomatch u_state.count_q
gold-nomatch u_state.waiting
gate-nomatch u_state.waiting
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
gold-nomatch u_state.g_ram.*.write_entry
gate-nomatch u_state.g_ram.*.write_entry
gold-nomatch u_state.g_ram.*.write_card
gate-nomatch u_state.g_ram.*.write_card
gold-nomatch u_state.g_ram.*.u_position.wr_data_i
gate-nomatch u_state.g_ram.*.u_position.wr_data_i
gold-nomatch u_state.g_ram.*.u_position.clk_i
gate-nomatch u_state.g_ram.*.u_position.clk_i
gold-nomatch u_state.g_ram.*.u_position.rd_addr_i
gate-nomatch u_state.g_ram.*.u_position.rd_addr_i
gold-nomatch u_state.g_ram.*.u_position.wr_addr_i
gate-nomatch u_state.g_ram.*.u_position.wr_addr_i
gold-nomatch u_state.g_ram.*.u_position.rd_en_i
gate-nomatch u_state.g_ram.*.u_position.rd_en_i
gold-nomatch u_state.g_ram.*.u_position.wr_en_i
gate-nomatch u_state.g_ram.*.u_position.wr_en_i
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

[strategy sby]
use sby
depth 4
engine abc pdr

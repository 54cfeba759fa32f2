# m007: written_valid_q leaves reset set, so the fetch stage may forward the
# all-zero row of reset for two cycles. Nothing is written from it, because
# no update is in the add stage then. Flops start at their reset values, and
# the RAM array is a black box behind its enables. A table of 8 rows of two
# 8-bit counters keeps the partitions few, since no step depends on the sizes.
# The write enable is merged into one partition with the write address and
# data of both RAMs, since a separate partition would leave it a free input
# of theirs.
[gold]
read_slang @ROOT@/dv/mutants/eqy/aln_eqy_ram_core.sv @ROOT@/dv/mutants/eqy/aln_ram_1r1w.sv @ROOT@/rtl/top/aln_csr_lane.sv --top aln_csr_lane -G Entries=8 -G Columns=2 -G CountBits=8
prep -top aln_csr_lane
flatten
dffinit -ff $adff Q ARST_VALUE

[gate]
read_slang @GATE@/dv/mutants/eqy/aln_eqy_ram_core.sv @GATE@/dv/mutants/eqy/aln_ram_1r1w.sv @GATE@/rtl/top/aln_csr_lane.sv --top aln_csr_lane -G Entries=8 -G Columns=2 -G CountBits=8
prep -top aln_csr_lane
flatten
dffinit -ff $adff Q ARST_VALUE

[match *]
gold-nomatch u_rows.wr_addr_i
gate-nomatch u_rows.wr_addr_i
gold-nomatch u_mirror.wr_addr_i
gate-nomatch u_mirror.wr_addr_i
gold-nomatch write_entry
gate-nomatch write_entry
gold-nomatch write_row
gate-nomatch write_row
gold-nomatch u_rows.wr_data_i
gate-nomatch u_rows.wr_data_i
gold-nomatch u_mirror.wr_data_i
gate-nomatch u_mirror.wr_data_i
gold-nomatch base_row
gate-nomatch base_row
gold-nomatch written_valid_q
gold-nomatch written_entry_q
gold-nomatch written_row_q
gold-nomatch write_row_q
gold-nomatch write_valid_q
gold-nomatch write_entry_q
gold-nomatch fetch_valid_q
gate-nomatch written_valid_q
gate-nomatch written_entry_q
gate-nomatch written_row_q
gate-nomatch write_row_q
gate-nomatch write_valid_q
gate-nomatch write_entry_q
gate-nomatch fetch_valid_q

[partition *]
merge write_enable u_rows.wr_en_i
merge write_enable u_mirror.wr_en_i
merge write_enable u_rows.write_data
merge write_enable u_rows.write_address
merge write_enable u_mirror.write_data
merge write_enable u_mirror.write_address

[strategy sby]
use sby
depth 4
engine abc pdr

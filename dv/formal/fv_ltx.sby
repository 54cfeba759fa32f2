# aln_ltx with every input free: spray writes, strobes, the peer's Acks and
# Naks, the link manager's mode, restart, replay and rescue requests.
# Eight ring slots, 12-bit sequences. The ring's read results and the
# CRC-32 are cut points whose values are free, because no sequence decision
# reads cell contents. Unbounded (k-induction of depth 8).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS aln_pkg.sv aln_ffs.sv aln_fifo.sv aln_ram_1r1w.sv aln_crc16.sv aln_crc32_128.sv aln_secded_enc.sv aln_secded_dec.sv aln_ltx_ring.sv aln_ltx_retry.sv aln_ltx_age.sv aln_ltx_hold.sv aln_ltx_tx.sv aln_ltx.sv fv_ltx.sv --top fv_ltx
cutpoint w:u_ltx.read_data w:u_ltx.read_single_err w:u_ltx.read_double_err w:u_ltx.read_syndrome w:u_ltx.rescue_single_err w:u_ltx.rescue_double_err w:u_ltx.rescue_error_word w:u_ltx.rescue_syndrome w:u_ltx.lmgr_o.rescue_cell w:u_ltx.u_tx.crc_out
prep -top fv_ltx

[files]
../../rtl/pkg/aln_pkg.sv
../../rtl/lib/aln_ffs.sv
../../rtl/lib/aln_fifo.sv
../../rtl/lib/aln_ram_1r1w.sv
../../rtl/lib/aln_crc16.sv
../../rtl/lib/aln_crc32_128.sv
../../rtl/lib/aln_secded_enc.sv
../../rtl/lib/aln_secded_dec.sv
../../rtl/link/aln_ltx_ring.sv
../../rtl/link/aln_ltx_retry.sv
../../rtl/link/aln_ltx_age.sv
../../rtl/link/aln_ltx_hold.sv
../../rtl/link/aln_ltx_tx.sv
../../rtl/link/aln_ltx.sv
fv_ltx.sv

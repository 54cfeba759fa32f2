# The order checks of fv_lrx: aln_lrx with two held cells and a receive FIFO
# of 32 words, every input free and the CRC units cut as in fv_lrx. PDR has
# no answer yet, so this is not one of the proofs of make formal.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D LRX_ORDER aln_pkg.sv aln_crc32_128.sv aln_crc16.sv aln_ram_1r1w.sv aln_lrx_frame.sv aln_lrx_seq.sv aln_lrx_fifo.sv aln_lrx_buf.sv aln_lrx.sv fv_lrx.sv --top fv_lrx
cutpoint w:u_lrx.u_frame.crc_out w:u_lrx.u_frame.crc16
prep -top fv_lrx

[files]
../../rtl/pkg/aln_pkg.sv
../../rtl/lib/aln_crc32_128.sv
../../rtl/lib/aln_crc16.sv
../../rtl/lib/aln_ram_1r1w.sv
../../rtl/link/aln_lrx_frame.sv
../../rtl/link/aln_lrx_seq.sv
../../rtl/link/aln_lrx_fifo.sv
../../rtl/link/aln_lrx_buf.sv
../../rtl/link/aln_lrx.sv
fv_lrx.sv

# aln_lrx with every input free: words from the wire, the link manager's
# enable and restart, the transmitter's sent flags and the merge's pops.
# Four held cells and a receive FIFO of 32 words. The CRC-32 and CRC-16 units are cut points
# whose results are free, so every cell can be good or bad whatever its
# words. Unbounded (k-induction of depth 10).
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS aln_pkg.sv aln_crc32_128.sv aln_crc16.sv aln_ram_1r1w.sv aln_lrx_frame.sv aln_lrx_seq.sv aln_lrx_fifo.sv aln_lrx_buf.sv aln_lrx.sv fv_lrx.sv --top fv_lrx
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

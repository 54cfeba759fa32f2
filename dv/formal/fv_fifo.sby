[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS aln_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo

[files]
../../rtl/lib/aln_fifo.sv
fv_fifo.sv

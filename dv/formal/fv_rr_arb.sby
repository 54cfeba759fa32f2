[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS aln_ffs.sv aln_rr_arb.sv fv_rr_arb.sv --top fv_rr_arb
prep -top fv_rr_arb

[files]
../../rtl/lib/aln_ffs.sv
../../rtl/lib/aln_rr_arb.sv
fv_rr_arb.sv

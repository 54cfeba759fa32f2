[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G DataWidth=32 aln_secded_enc.sv aln_secded_dec.sv fv_secded.sv --top fv_secded
prep -top fv_secded

[files]
../../rtl/lib/aln_secded_enc.sv
../../rtl/lib/aln_secded_dec.sv
fv_secded.sv

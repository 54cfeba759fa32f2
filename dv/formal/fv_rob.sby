# aln_rob_window of one bank with two contexts and a window of eight
# sequences, the release engine and the dispatcher modelled around it.
# Unbounded (k-induction of depth 8). Bitwuzla takes half the time of Yices
# here.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D ALN_FORMAL aln_pkg.sv aln_rob_pkg.sv aln_ffs.sv aln_ram_1r1w.sv aln_rob_queue.sv aln_rob_ready.sv aln_rob_window.sv fv_rob.sv --top fv_rob
prep -top fv_rob

[files]
../../rtl/pkg/aln_pkg.sv
../../rtl/egress/aln_rob_pkg.sv
../../rtl/lib/aln_ffs.sv
../../rtl/lib/aln_ram_1r1w.sv
../../rtl/egress/aln_rob_queue.sv
../../rtl/egress/aln_rob_ready.sv
../../rtl/egress/aln_rob_window.sv
fv_rob.sv

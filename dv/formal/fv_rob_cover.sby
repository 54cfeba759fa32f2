# The covers of fv_rob: a release and a drop of the watched cell while it is
# held, so that the checks of fv_rob are not vacuous. Depth 12.
[options]
mode cover
depth 12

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

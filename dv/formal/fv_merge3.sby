# aln_rob_merge at 3 links with the buffer's lanes open: any head within
# 3 x 10 + 3 = 33 cycles, a data head within 3 x 2 + 1 = 7. Each link is
# modelled as a receiver of four held cells that completes at most one cell
# every fourth cycle. Unbounded (PDR).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D ALN_FORMAL -D ALN_FORMAL_LINKS=3 aln_pkg.sv aln_rob_pkg.sv aln_ffs.sv aln_fifo.sv aln_rr_arb.sv aln_ram_1r1w.sv aln_rob_queue.sv aln_rob_merge.sv fv_merge.sv --top fv_merge
prep -top fv_merge

[files]
../../rtl/pkg/aln_pkg.sv
../../rtl/egress/aln_rob_pkg.sv
../../rtl/lib/aln_ffs.sv
../../rtl/lib/aln_fifo.sv
../../rtl/lib/aln_rr_arb.sv
../../rtl/lib/aln_ram_1r1w.sv
../../rtl/egress/aln_rob_queue.sv
../../rtl/egress/aln_rob_merge.sv
fv_merge.sv

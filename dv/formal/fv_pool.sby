# aln_csched_pool at the reduced configuration (4 sources, 4 entry lanes),
# every pool size. Unbounded (k-induction of depth 6).
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D ALN_REDUCED aln_pkg.sv aln_csched_pkg.sv aln_csched_pool.sv fv_pool.sv --top fv_pool
prep -top fv_pool

[files]
../../rtl/pkg/aln_pkg.sv
../../rtl/egress/aln_csched_pkg.sv
../../rtl/egress/aln_csched_pool.sv
fv_pool.sv

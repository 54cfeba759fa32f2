# m042: the turn-back queue's choice_q leaves reset all ones, but it is
# reloaded every cycle and read only by turn_open, which also needs a
# turn-back cell waiting, and the turn-back count resets to 0. The spray runs on the reduced build with
# only word 0 of its cells at the ports, flops at their reset values and the
# FIFO slots at zero.
#
# The other words of a turned-back cell circle between the lane 2 output
# register and the turn-back queue, so constant propagation cannot remove
# them. We map to single-bit cells, which lets opt_clean drop those loops
# because no output sees them, and split the nets so the unused wire bits go
# too. Internal names are then hidden and every output is proved in one
# partition. This partitions in about half a minute, but PDR does not
# finish on the whole spray.
[gold]
read_slang -D ALN_REDUCED @ROOT@/rtl/pkg/aln_pkg.sv @ROOT@/rtl/lib/aln_fifo.sv @ROOT@/rtl/lib/aln_ffs.sv @ROOT@/rtl/lib/aln_rr_arb.sv @ROOT@/rtl/ingress/aln_spray_pkg.sv @ROOT@/rtl/ingress/aln_spray_rank.sv @ROOT@/rtl/ingress/aln_spray_pick.sv @ROOT@/rtl/ingress/aln_spray_choose.sv @ROOT@/rtl/ingress/aln_spray_room.sv @ROOT@/rtl/ingress/aln_spray_intake.sv @ROOT@/rtl/ingress/aln_spray_turn.sv @ROOT@/rtl/ingress/aln_spray_control.sv @ROOT@/rtl/ingress/aln_spray_slice.sv @ROOT@/rtl/ingress/aln_spray.sv @ROOT@/dv/mutants/eqy/aln_eqy_spray_env.sv --top aln_eqy_spray_env
prep -top aln_eqy_spray_env
flatten
memory_map
opt -full
dffinit -ff $adff Q ARST_VALUE
setundef -zero -init
techmap
opt -fast
splitnets
rename -hide w:* i:* o:* %u %d
opt_clean -purge

[gate]
read_slang -D ALN_REDUCED @GATE@/rtl/pkg/aln_pkg.sv @GATE@/rtl/lib/aln_fifo.sv @GATE@/rtl/lib/aln_ffs.sv @GATE@/rtl/lib/aln_rr_arb.sv @GATE@/rtl/ingress/aln_spray_pkg.sv @GATE@/rtl/ingress/aln_spray_rank.sv @GATE@/rtl/ingress/aln_spray_pick.sv @GATE@/rtl/ingress/aln_spray_choose.sv @GATE@/rtl/ingress/aln_spray_room.sv @GATE@/rtl/ingress/aln_spray_intake.sv @GATE@/rtl/ingress/aln_spray_turn.sv @GATE@/rtl/ingress/aln_spray_control.sv @GATE@/rtl/ingress/aln_spray_slice.sv @GATE@/rtl/ingress/aln_spray.sv @GATE@/dv/mutants/eqy/aln_eqy_spray_env.sv --top aln_eqy_spray_env
prep -top aln_eqy_spray_env
flatten
memory_map
opt -full
dffinit -ff $adff Q ARST_VALUE
setundef -zero -init
techmap
opt -fast
splitnets
rename -hide w:* i:* o:* %u %d
opt_clean -purge

[partition *]
merge *_o

[strategy sby]
use sby
depth 4
engine abc pdr

# m045: the off-by-one hit the width of a cast, the compared value is the same
[gold]
read_slang @ROOT@/rtl/ingress/aln_spray_pick.sv --top aln_spray_pick
prep -top aln_spray_pick

[gate]
read_slang @GATE@/rtl/ingress/aln_spray_pick.sv --top aln_spray_pick
prep -top aln_spray_pick

[strategy sat]
use sat
depth 1

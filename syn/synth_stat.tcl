# Statistics of a split unit, read back from the netlists of its parts
set top $::env(ALN_TOP)
set libdir $::env(ALN_LIBDIR)
set out $::env(ALN_OUT)
set libs {}
foreach name {AO INVBUF OA SIMPLE SEQ} {
  yosys read_liberty -lib $libdir/$name.lib
  lappend libs -liberty $libdir/$name.lib
}
yosys read_verilog -lib $out/$top.macros.v
yosys read_verilog $out/$top.v
yosys hierarchy -top $top
yosys tee -o $out/$top.stat.txt stat -top $top {*}$libs

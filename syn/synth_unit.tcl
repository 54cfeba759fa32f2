# Yosys mapping of one unit onto the ASAP7 RVT slow-corner cells
set top $::env(ALN_TOP)
set filelist $::env(ALN_FILELIST)
set libdir $::env(ALN_LIBDIR)
set out $::env(ALN_OUT)
set libs {}
foreach name {AO INVBUF OA SIMPLE SEQ} {
  lappend libs -liberty $libdir/$name.lib
}

# Read and elaborate
# Every RAM wrapper instance becomes a black box so that arrays never turn
# into flops. read_slang refuses to black-box a module with a type parameter,
# so the wrapper is elaborated and emptied afterwards.
yosys read_slang -f $filelist --top $top -D SYNTHESIS --keep-hierarchy
yosys hierarchy -top $top
yosys blackbox aln_ram_1r1w*

# Generic synthesis
# Flops take the name of the register they drive before mapping, because the
# mapped flop drives a private net through QN and would otherwise be reported
# as a bare number.
yosys synth -top $top -flatten -noabc
yosys rename -wire t:\$_*DFF*

# Technology mapping
# The x1p and xp drive strengths and the scan and gating cells are left out,
# as the ASAP7 platform of the OpenROAD flow does. We map with one round of
# the flow's speed script, because five rounds took over 15 minutes on a
# unit of 10,000 flops and gained little before placement. Above 200,000
# generic cells the choice step (&dch) is dropped as well, so that the largest
# units map in reasonable time. With it, ABC ran for 16 minutes on the credit
# scheduler.
yosys tee -q -o $out/$top.generic.txt stat
set generic_file [open $out/$top.generic.txt]
regexp {(\d+) cells} [read $generic_file] -> generic_cells
close $generic_file
set abc_script abc.script
if {$generic_cells > 200000} {
  set abc_script abc_light.script
}
set handle [open $out/abc_script.txt w]
puts $handle "$abc_script $generic_cells"
close $handle

yosys dfflibmap -liberty $libdir/SEQ.lib
yosys abc -script $::env(ALN_SYN_DIR)/$abc_script -D 2353 {*}$libs \
  -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*

yosys opt_clean
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Reports and netlists
yosys tee -o $out/$top.stat.txt stat {*}$libs
yosys write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
yosys write_verilog -noattr -blackboxes $out/$top.macros.v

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
yosys synth -top $top -flatten -noabc

# Technology mapping
# The x1p and xp drive strengths and the scan and gating cells are left out,
# as the ASAP7 platform of the OpenROAD flow does. We map with one round of
# the flow's speed script, because five rounds took over 15 minutes on a
# unit of 10,000 flops and gained little before placement.
yosys dfflibmap -liberty $libdir/SEQ.lib
yosys abc -script $::env(ALN_SYN_DIR)/abc.script -D 2353 {*}$libs \
  -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*

# Register names are kept so that timing reports can be read
yosys opt_clean
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Reports and netlists
yosys tee -o $out/$top.stat.txt stat {*}$libs
yosys write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
yosys write_verilog -noattr -blackboxes $out/$top.macros.v

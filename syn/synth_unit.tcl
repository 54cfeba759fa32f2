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

# Kept submodules
# In the hierarchical mode every module instantiated by the top keeps its own
# module and everything below it is flattened into it. read_slang names each
# instance its own module, so no module is shared between two instances.
if {$::env(ALN_HIERARCHICAL) == 1} {
  yosys setattr -mod -set keep_hierarchy 1 $top/c:* %M
}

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
set generic_cells {}
set name {}
foreach line [split [read $generic_file] \n] {
  if {[regexp {^=== (.+) ===$} $line -> name]} {
    continue
  }
  if {$name ne {} && $name ne "design hierarchy" && [regexp {^\s*(\d+) cells$} $line -> count]} {
    lappend generic_cells $name $count
    set name {}
  }
}
close $generic_file
if {$generic_cells eq {}} {
  error "no cell count in $top.generic.txt"
}

yosys dfflibmap -liberty $libdir/SEQ.lib

# ABC maps each module on its own, so the script is chosen per module.
# Brackets in a module name are globbing classes to Yosys, so they are
# matched by any character.
set handle [open $out/abc_script.txt w]
foreach {name count} $generic_cells {
  set abc_script abc.script
  if {$count > 200000} {
    set abc_script abc_light.script
  }
  puts $handle "$abc_script $count $name"
  yosys abc -script $::env(ALN_SYN_DIR)/$abc_script -D 2353 {*}$libs \
    -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG* \
    [string map {[ ? ] ?} $name]
}
close $handle

yosys opt_clean
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Reports and netlists
yosys tee -o $out/$top.stat.txt stat -top $top {*}$libs
yosys write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
yosys write_verilog -noattr -blackboxes $out/$top.macros.v

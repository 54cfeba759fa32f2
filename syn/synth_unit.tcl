# Yosys mapping of one unit onto the ASAP7 RVT slow-corner cells
set top $::env(ALN_TOP)
set filelist $::env(ALN_FILELIST)
set libdir $::env(ALN_LIBDIR)
set out $::env(ALN_OUT)
set part $::env(ALN_PART)
set libs {}
foreach name {AO INVBUF OA SIMPLE SEQ} {
  lappend libs -liberty $libdir/$name.lib
}

# Reports and netlists of a split unit are written per part
set stem $out/$top
if {$part ne {} && $part ne "list"} {
  set stem $out/parts/$::env(ALN_PART_NAME)
}

# Read and elaborate
# Every RAM wrapper instance becomes a black box so that arrays never turn
# into flops. read_slang refuses to black-box a module with a type parameter,
# so the wrapper is elaborated and emptied afterwards. The parts of a split
# unit read the design as elaborated once for the list of parts.
if {$part eq {} || $part eq "list"} {
  yosys read_slang -f $filelist --top $top -D SYNTHESIS --keep-hierarchy
  yosys hierarchy -top $top
  yosys blackbox aln_ram_1r1w*
} else {
  yosys read_rtlil $out/parts/elaborated.il
}

# Kept submodules
# In the hierarchical mode every module instantiated by the top keeps its own
# module and everything below it is flattened into it. read_slang names each
# instance its own module, so no module is shared between two instances.
if {$::env(ALN_HIERARCHICAL) == 1 && $part eq {}} {
  yosys setattr -mod -set keep_hierarchy 1 $top/c:* %M
}

# Parts of a split unit
# A split unit maps every kept submodule in a Yosys run of its own and then
# the top with the submodules as black boxes, so that the peak memory is set
# by the largest parts and not by the whole unit.
if {$part eq "list"} {
  yosys write_rtlil $out/parts/elaborated.il
  yosys tee -q -o $out/parts/list.txt select -list-mod $top/c:* %M A:blackbox %d
  exit
} elseif {$part eq "top"} {
  yosys blackbox $top/c:* %M
} elseif {$part ne {}} {
  yosys hierarchy -top $part
  set top $part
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
yosys tee -q -o $stem.generic.txt stat
set generic_file [open $stem.generic.txt]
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
  error "no cell count in $stem.generic.txt"
}

yosys dfflibmap -liberty $libdir/SEQ.lib

# ABC maps each module on its own, so the script is chosen per module.
# Brackets in a module name are globbing classes to Yosys, so they are
# matched by any character.
set handle [open $out/abc_script.txt a]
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
# Only the RAM wrappers are written as black boxes, because the kept
# submodules are black boxes too while the top of a split unit is mapped.
yosys tee -o $stem.stat.txt stat -top $top {*}$libs
yosys write_verilog -noattr -noexpr -nohex -nodec $stem.v
yosys select =t:aln_ram_1r1w* %M
yosys write_verilog -noattr -blackboxes -selected $stem.macros.v
yosys select -clear

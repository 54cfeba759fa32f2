# Pre-placement timing of one synthesized unit at 425 MHz
set top $::env(ALN_TOP)
set libdir $::env(ALN_LIBDIR)
set out $::env(ALN_OUT)
set platform $::env(FLOW_HOME)/platforms/asap7

# Libraries and netlist
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $out/$top.macros.lef
foreach name {AO INVBUF OA SIMPLE SEQ} {
  read_liberty $libdir/$name.lib
}
read_liberty $out/$top.macros.lib
read_verilog $out/$top.mapped.v
link_design $top
set ::env(DESIGN_NAME) $top
source $::env(ALN_SDC)

# Fanout repair
# Without placement there is no wire load, so the only long nets are the ones
# of high fanout. They are buffered as the layout flow would do. Plain
# repair_design inserts no buffer on an unplaced netlist, so the gain-based
# pre-placement mode is used. The buffers of ABC are removed first, as the
# layout flow does before placement, because ABC buffers a net of thousands
# of loads as a chain and that chain cost the register block 200 ps.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 16 [current_design]
remove_buffers
repair_design -pre_placement -buffer_gain 4.0

# Nets still above the fanout limit
set crowded {}
foreach net [get_nets *] {
  if {[get_full_name $net] in {clk_i rst_ni}} {
    continue
  }
  set pins [get_pins -quiet -of_objects $net]
  if {[llength $pins] <= 33} {
    continue
  }

  # The single tie cell of each level drives every unused set or reset pin
  set tied 0
  foreach pin $pins {
    if {[string match TIE* [get_property [get_cells -of_objects $pin] ref_name]]} {
      set tied 1
      break
    }
  }
  if {!$tied} {
    lappend crowded [list [llength $pins] [get_full_name $net]]
  }
}
set handle [open $out/$top.fanout.rpt w]
puts $handle "high-fanout nets: [llength $crowded]"
foreach entry [lrange [lsort -integer -decreasing -index 0 $crowded] 0 19] {
  puts $handle "net [lindex $entry 1] pins [lindex $entry 0]"
}
close $handle

# Reports
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout net} -digits 1 > $out/$top.paths.rpt
report_worst_slack -max -digits 1 > $out/$top.slack.rpt
report_tns -digits 1 >> $out/$top.slack.rpt

# Worst paths into each kept submodule
# Only a hierarchical netlist names cells with a slash, after the instance of
# the kept module they sit in. Outputs and flops of the top are a group too.
set groups [dict create outputs [all_outputs]]
foreach pin [all_registers -data_pins] {
  set parts [split [get_full_name $pin] /]
  set owner top
  if {[llength $parts] > 2} {
    set owner [lindex $parts 0]
  }
  dict lappend groups $owner $pin
}
set kept [lsearch -all -inline -not -regexp [dict keys $groups] {^(outputs|top)$}]
if {$kept ne {}} {
  file delete $out/$top.instances.rpt
  foreach owner [lsort [dict keys $groups]] {
    set handle [open $out/$top.instances.rpt a]
    puts $handle "\nEndpoints in $owner"
    close $handle
    report_checks -path_delay max -to [dict get $groups $owner] -group_path_count 5 \
      -endpoint_path_count 1 -format summary -digits 1 >> $out/$top.instances.rpt
  }
}

# Cell area after buffering
# The RAM abstracts carry a made-up outline, so their area is taken out.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  }
}
set handle [open $out/$top.area.rpt w]
puts $handle [format "Design area %.1f u^2" [expr {[rsz::design_area] * 1e12 - $macro_area}]]
close $handle
exit

# Hold violations at the fast corner before hold repair, by kind of path
source $::env(SCRIPTS_DIR)/load.tcl
set stage 4_1_pre_repair_hold_setup
if {[info exists ::env(ALN_HOLD_STAGE)]} {
  set stage $::env(ALN_HOLD_STAGE)
}
load_design $stage.odb $stage.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
estimate_parasitics -placement

proc point_kind {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  if {[string match fakeregfile* [get_name [[$pin instance] cell]]]} {
    return macro
  }
  return flop
}

# Count and total of the violating endpoints, one worst path each
proc count_violations {label} {
  set paths [find_timing_paths -path_delay min -scenes [sta::find_scene BC] \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set total [dict create]
  foreach path_end $paths {
    set start [lindex [[$path_end path] pins] end]
    set kind "[point_kind $start] to [point_kind [$path_end pin]]"
    set slack [sta::time_sta_ui [$path_end slack]]
    dict incr total "$kind count"
    if {![dict exists $total "$kind tns"]} {
      dict set total "$kind tns" 0
    }
    dict set total "$kind tns" [expr {[dict get $total "$kind tns"] + $slack}]
  }
  puts "hold $label: [llength $paths] endpoints below zero"
  foreach key [lsort [dict keys $total "* count"]] {
    set kind [string range $key 0 end-6]
    puts [format "hold %s: %-14s %6d endpoints, tns %.0f ps" $label $kind \
      [dict get $total "$kind count"] [dict get $total "$kind tns"]]
  }
}

# The constraints as they are, then with the older ones put back one by one
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
count_violations "as constrained"

set_clock_uncertainty -hold 50 [get_clocks core_clock]
count_violations "with 50 ps hold uncertainty"

unset_input_delay -min -clock core_clock $data_inputs
unset_output_delay -min -clock core_clock [all_outputs]
set_input_delay -min 20 -clock core_clock $data_inputs
set_output_delay -min 20 -clock core_clock [all_outputs]
count_violations "with 50 ps and ports on the ideal edge"

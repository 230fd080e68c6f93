# Figures of the finished layout for scripts/pnr.sh, one "name value" a line.
# The flow's own metrics give the worst over both corners, so setup is read
# at WC and hold at BC here.
set report_file [open $::env(REPORTS_DIR)/6_lrc_layout.rpt w]

# CORNERS
set setup_scene [sta::find_scene WC]
set hold_scene [sta::find_scene BC]
if { $setup_scene eq "NULL" || $hold_scene eq "NULL" } {
  error "layout report: corners WC and BC are not defined"
}
puts $report_file [format "setup_wns %.1f" \
  [expr { min(0.0, [sta::time_sta_ui [sta::worst_slack_scene $setup_scene max]]) }]]
puts $report_file [format "setup_ws %.1f" \
  [sta::time_sta_ui [sta::worst_slack_scene $setup_scene max]]]
puts $report_file [format "setup_tns %.1f" \
  [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $setup_scene max]]]
puts $report_file [format "hold_ws %.1f" \
  [sta::time_sta_ui [sta::worst_slack_scene $hold_scene min]]]

# Register-to-register paths alone, as in the synthesis notes
foreach {name bound scene} {internal_setup_ws max WC internal_hold_ws min BC} {
  set paths [find_timing_paths -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -path_delay $bound -scenes $scene -group_path_count 1]
  if { [llength $paths] != 1 } {
    error "layout report: no register-to-register path at $scene"
  }
  puts $report_file [format "$name %.1f" [get_property [lindex $paths 0] slack]]
}

# RESET RELEASE
# Recovery at WC and removal at BC on the asynchronous pins of the registers.
# A design with a reset input and no such path reports none, which fails.
set ::sta_recovery_removal_checks_enabled 1
if { [llength [get_ports -quiet rst_n]] == 0 } {
  puts $report_file "reset_port none"
} else {
  foreach {name bound scene} {recovery_ws max WC removal_ws min BC} {
    set paths [find_timing_paths -to [all_registers -async_pins] -path_delay $bound \
      -scenes $scene -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $report_file "$name none"
      continue
    }
    set path [lindex $paths 0]
    puts $report_file [format "$name %.1f" [get_property $path slack]]
    puts $report_file "${name}_from [get_full_name [get_property $path startpoint]]"
    puts $report_file "${name}_to [get_full_name [get_property $path endpoint]]"
  }
}

# CELLS AND AREA
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master isEndCap] || [$master getType] eq "CORE_WELLTAP" } {
    continue
  }
  incr cells
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
}
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]
puts $report_file "cells $cells"
puts $report_file [format "area %.1f" $area]
puts $report_file [format "utilization %.1f" [expr { 100.0 * $area / $core_area }]]

# ROUTING
# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report_file "unrouted_nets $unrouted"

close $report_file

# PORT PATHS
# Worst input and output hold path at both corners, with the clock path to
# the reference register expanded
set paths_file $::env(REPORTS_DIR)/6_lrc_port_paths.rpt
file delete -force $paths_file
set ports_in [all_inputs -no_clocks]
set ports_out [all_outputs]
foreach scene {BC WC} {
  report_checks -from $ports_in -path_delay min -scenes $scene -format full_clock_expanded \
    >> $paths_file
  report_checks -to $ports_out -path_delay min -scenes $scene -format full_clock_expanded \
    >> $paths_file
}

# Worst recovery path at WC and removal path at BC
if { [llength [get_ports -quiet rst_n]] > 0 } {
  set async_pins [all_registers -async_pins]
  report_checks -to $async_pins -path_delay max -scenes WC -format full_clock_expanded \
    >> $paths_file
  report_checks -to $async_pins -path_delay min -scenes BC -format full_clock_expanded \
    >> $paths_file
}

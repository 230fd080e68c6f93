foreach lib $::env(LRC_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(LRC_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(LRC_UNIT)
read_sdc $::env(LRC_SDC)

# Reset nets are not buffered before placement, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# The synchronized reset of the full design also reaches data pins through
# logic, over the same unbuffered net. Its paths are left to layout, as those
# of rst_n are in a unit's own run.
set reset_sync [get_cells -quiet u_rst_sync*]
if {[llength $reset_sync] > 0} {
  set_false_path -from $reset_sync
}

# SUMMARY
puts "lrc_timing tns [format %.1f [total_negative_slack -max]]"
puts "lrc_timing endpoints_failing [sta::endpoint_violation_count max]"

# WORST PATHS
# Paths are found after the summary because a new search frees the old ones.
# Only the worst bit of each pair of start and end signals is listed.
proc signal_name {pin} {
  set name [get_full_name $pin]
  if {![sta::Pin_is_top_level_port $pin]} {
    set name [file dirname $name]
  }
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc list_paths {tag paths} {
  set listed {}
  foreach path $paths {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    set pair "[signal_name $start] [signal_name $end]"
    if {[lsearch -exact $listed $pair] >= 0} {
      continue
    }
    lappend listed $pair

    set levels 0
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      if {[get_property $pin direction] eq "output" && ![sta::Pin_is_top_level_port $pin]} {
        incr levels
      }
    }
    if {![sta::Pin_is_top_level_port $start]} {
      incr levels -1
    }
    set slack [format %.1f [get_property $path slack]]
    puts "lrc_$tag $slack $levels [get_full_name $start] [get_full_name $end]"
    if {[llength $listed] == 5} {
      break
    }
  }
}

# All paths
set paths [find_timing_paths -path_delay max -group_path_count 5000 \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  puts "lrc_timing no_paths"
  exit 1
}
puts "lrc_timing wns [format %.1f [get_property [lindex $paths 0] slack]]"
list_paths path $paths

# Register to register, macros included
set storage [concat [all_registers] [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram7_*"] [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile_*"]]
set paths [find_timing_paths -path_delay max -from $storage -to $storage \
  -group_path_count 5000 -endpoint_path_count 1 -sort_by_slack]
if {[llength $paths] > 0} {
  puts "lrc_timing internal_wns [format %.1f [get_property [lindex $paths 0] slack]]"
  list_paths internal $paths
}

# Register to register, per submodule of a netlist synthesized with its
# hierarchy kept: the worst path that ends inside each top-level instance
foreach lib_cell [get_lib_cells */*] {
  set is_lib([get_name $lib_cell]) 1
}
foreach cell [get_cells *] {
  if {[info exists is_lib([get_property $cell ref_name])]} {
    continue
  }
  set name [get_full_name $cell]
  set inside {}
  foreach item $storage {
    if {[string match "$name/*" [get_full_name $item]]} {
      lappend inside $item
    }
  }
  if {[llength $inside] == 0} {
    continue
  }
  set paths [find_timing_paths -path_delay max -from $storage -to $inside \
    -group_path_count 5000 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] > 0} {
    list_paths "module" $paths
  }
}

report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1

foreach lib $::env(LRC_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(LRC_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(LRC_UNIT)
read_sdc $::env(LRC_SDC)

# RESET RELEASE
# A unit's rst_n port drives its reset pins as an ideal net before placement,
# so recovery is checked against the port budget and any gates on the way,
# without the tree that layout builds.
set sta_recovery_removal_checks_enabled 1

# Linked to the unit netlists, the release of lrc_rst_sync runs on one
# unbuffered net to every reset pin of the design, and its delay there is an
# extrapolation of one gate. Paths are therefore cut at the unit rst_n pins.
# The glue alone is timed up to those pins and every unit from its own port.
set unit_resets {}
set glue_resets {}
if {$::env(LRC_UNIT) eq "lrc_top"} {
  foreach cell [get_cells -quiet u_*] {
    set pins [get_pins -quiet [get_full_name $cell]/rst_n]
    if {[get_property $cell is_hierarchical]} {
      set unit_resets [concat $unit_resets $pins]
    } else {
      set glue_resets [concat $glue_resets $pins]
    }
  }
}
if {[llength $unit_resets] > 0} {
  set_false_path -through $unit_resets
}

# SUMMARY
puts "lrc_timing tns [format %.1f [total_negative_slack -max]]"
puts "lrc_timing endpoints_failing [sta::endpoint_violation_count max]"

# Worst recovery at a unit's reset pins, and with the units as black boxes
# the glue's release at their rst_n pins
set async_paths [find_timing_paths -to [all_registers -async_pins] -path_delay max \
  -group_path_count 1 -sort_by_slack]
if {[llength $async_paths] > 0} {
  puts "lrc_timing recovery_wns [format %.1f [get_property [lindex $async_paths 0] slack]]"
}
if {[llength $glue_resets] > 0} {
  set release_paths [find_timing_paths -to $glue_resets -path_delay max \
    -group_path_count 1 -sort_by_slack]
  if {[llength $release_paths] > 0} {
    set path [lindex $release_paths 0]
    puts "lrc_timing reset_release [format %.1f [get_property $path slack]]"
    puts "lrc_timing reset_release_path [get_full_name [get_property $path startpoint]]\
      [get_full_name [get_property $path endpoint]]"
  }
}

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

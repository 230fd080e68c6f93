# The port delays of syn/constraint.sdc are taken from an ideal clock. In the
# full design the registers on the far side of each port hang on the same
# clock tree, so once the tree is built the port delays are moved by its
# insertion delay, before the flow repairs timing. The longest insertion
# delay goes to maximum input and minimum output delays and the shortest to
# minimum input and maximum output delays, which is the pessimistic choice
# for both setup and hold.
proc lrc_port_delays_from_clock_tree { } {
  set earliest ""
  set latest ""
  foreach pin [get_pins -of_objects [all_registers] -filter "is_clock"] {
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if { $early eq "" || $late eq "" } {
      continue
    }
    if { $earliest eq "" || $early < $earliest } {
      set earliest $early
    }
    if { $latest eq "" || $late > $latest } {
      set latest $late
    }
  }
  if { $earliest eq "" } {
    error "layout: no clock arrival at any register"
  }

  set count 0
  set sdc [open $::env(RESULTS_DIR)/3_place.sdc]
  foreach line [split [read $sdc] "\n"] {
    if { ![regexp {^set_(input|output)_delay ([-0-9.]+) (.*-(min|max) .*)$} $line \
        -> direction value rest bound] } {
      continue
    }
    if { $direction eq "input" } {
      set shift [expr { $bound eq "max" ? $latest : $earliest }]
    } else {
      set shift [expr { $bound eq "max" ? -$earliest : -$latest }]
    }
    # Without -add_delay the new value replaces the old one of the same bound
    regsub { -add_delay} $rest "" rest
    eval "set_${direction}_delay [expr { $value + $shift }] $rest"
    incr count
  }
  close $sdc
  if { $count == 0 } {
    error "layout: no port delay found in 3_place.sdc"
  }

  set report [open $::env(REPORTS_DIR)/4_lrc_port_delays.rpt w]
  puts $report [format "clock_latency_min %.1f" $earliest]
  puts $report [format "clock_latency_max %.1f" $latest]
  puts $report "port_delays_moved $count"
  close $report
  puts [format "layout: %d port delays moved by the clock insertion delay (%.1f to %.1f ps)" \
    $count $earliest $latest]
}

proc lrc_before_repair { } {
  lrc_port_delays_from_clock_tree
}
source [file join [file dirname [info script]] layout_repair.tcl]

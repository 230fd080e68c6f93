# PORT DELAYS
# The SDC times ports against an ideal clock, while in the full design the
# registers on the far side of each port hang on the same clock tree. Before
# each timing repair on the built tree (after the clock tree and after global
# routing), inputs are taken relative to the register of the unit that the
# clock reaches first and outputs relative to the one it reaches last
# (-reference_pin), so STA reads the arrival at the corner it checks. A port
# delay keeps one reference pin for both bounds, so the maximum delays also
# carry the clock skew at WC, which charges the whole skew to setup.
proc lrc_port_delays_on_clock_tree { } {
  set early ""
  set late ""
  foreach pin [get_pins -of_objects [all_registers] -filter "is_clock"] {
    # Memory macros and laid-out blocks are left out. Their clock pins sit
    # deeper in the tree than any flip-flop, and the registers across a port
    # in the full design are flip-flops.
    set instance [sta::sta_to_db_inst [get_cells -of_objects $pin]]
    if { [[$instance getMaster] isBlock] } {
      continue
    }
    set arrival_early [get_property $pin arrival_min_rise]
    set arrival_late [get_property $pin arrival_max_rise]
    if { $arrival_early eq "" || $arrival_late eq "" } {
      continue
    }
    if { $early eq "" || $arrival_early < $earliest } {
      set early $pin
      set earliest $arrival_early
    }
    if { $late eq "" || $arrival_late > $latest } {
      set late $pin
      set latest $arrival_late
    }
  }
  if { $early eq "" } {
    error "layout: no clock arrival at any flip-flop"
  }

  sta::redirect_string_begin
  report_clock_latency -scenes WC -digits 1
  set latency [sta::redirect_string_end]
  set skew ""
  foreach line [split $latency "\n"] {
    if { [regexp {^\s*([0-9.]+)\s+skew$} $line -> skew] } {
      break
    }
  }
  if { $skew eq "" } {
    error "layout: no clock skew at WC in report_clock_latency"
  }

  set count 0
  set reset_count 0
  set sdc [open $::env(RESULTS_DIR)/3_place.sdc]
  foreach line [split [read $sdc] "\n"] {
    if { ![regexp {^set_(input|output)_delay ([-0-9.]+) (.*)$} $line -> direction value rest] } {
      continue
    }
    set reference [expr { $direction eq "input" ? $early : $late }]
    # Without -add_delay the new delay replaces the one from the SDC
    regsub { -add_delay} $rest "" rest
    if { [regexp { -(min|max) } $rest -> bound] } {
      set bounds [list $bound ""]
    } else {
      set bounds {min -min max -max}
    }
    foreach {bound flag} $bounds {
      set delay [expr { $bound eq "max" ? $value + $skew : $value }]
      eval "set_${direction}_delay $delay $flag -reference_pin \$reference $rest"
      incr count
      if { [string match "*get_ports {rst_n}*" $rest] } {
        incr reset_count
      }
    }
  }
  close $sdc
  if { $count == 0 } {
    error "layout: no port delay found in 3_place.sdc"
  }
  # The reset release is timed for recovery and removal from these delays
  if { [llength [get_ports -quiet rst_n]] > 0 && $reset_count != 2 } {
    error "layout: rst_n has $reset_count port delays in 3_place.sdc, expected a minimum and a maximum"
  }

  set report [open $::env(REPORTS_DIR)/lrc_port_delays.rpt w]
  puts $report "input_reference [get_full_name $early]"
  puts $report "output_reference [get_full_name $late]"
  puts $report [format "clock_arrival_min %.1f" $earliest]
  puts $report [format "clock_arrival_max %.1f" $latest]
  puts $report "clock_skew_wc $skew"
  puts $report "port_delays_moved $count"
  puts $report "reset_delays_moved $reset_count"
  puts $report $latency
  close $report
  puts "layout: $count port delays on the clock tree, skew $skew ps at WC"
}

proc lrc_before_repair { } {
  lrc_port_delays_on_clock_tree
}

# Repair sees the reset release through the recovery and removal checks
set sta_recovery_removal_checks_enabled 1
source [file join [file dirname [info script]] layout_repair.tcl]

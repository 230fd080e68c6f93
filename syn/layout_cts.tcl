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
  foreach block [lindex [lrc_clock_sinks] 0] {
    puts $report "block_lag [get_full_name $block] [lrc_block_lag $block $early]"
  }
  puts $report $latency
  close $report
  puts "layout: $count port delays on the clock tree, skew $skew ps at WC"
}

proc lrc_before_repair { } {
  lrc_port_delays_on_clock_tree
}

# BLOCK CLOCKS
# A laid-out block reaches its registers through its own tree, whose delay
# its timing model gives as min_clock_tree_path and max_clock_tree_path. The
# clock tree step balances that delay against the average arrival at the
# unit's registers, so a block's first register can see the clock well after
# the unit's first register, which the input delays are tied to. Every unit
# input that goes straight into such a block then needs hold buffers next to
# the block's pins. Right after the tree is built, the unit's own registers
# are delayed at the root of their subtree until the latest block's first
# register sees the clock within one delay step of the unit's first register
# at one corner. That is WC in practice, because the block pins hang on long
# wires whose delay does not shrink at BC. A block whose first register would
# see the clock before the unit's first register is delayed at its own clock
# pin, so that the input reference stays the first register of the unit.
set ::lrc_clock_delay_cell BUFx6f_ASAP7_75t_R
set ::lrc_clock_delay_count 0

proc lrc_clock_arrival { pin corner } {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 3 $pin
  set text [sta::redirect_string_end]
  if { ![regexp {\^\)\s+r\s+([-0-9.]+):} $text -> arrival] } {
    error "layout: no rising clock arrival at [get_full_name $pin] at $corner"
  }
  return $arrival
}

# Clock tree delay of a block (min or max) from its abstract at one corner
proc lrc_block_tree_delay { master pin corner bound } {
  set found ""
  foreach file $::env(${corner}_LIB_FILES) {
    if { [file tail $file] eq "${master}_${corner}.lib" } {
      set found $file
    }
  }
  if { $found eq "" } {
    error "layout: no $corner timing model of block $master"
  }
  set channel [open $found]
  set text [read $channel]
  close $channel
  if { ![regexp {time_unit\s*:\s*"1ps"} $text] } {
    error "layout: $found is not in ps"
  }
  set start [string first "pin(\"$pin\")" $text]
  set pattern [format {timing_type\s*:\s*%s_clock_tree_path;\s*cell_rise\(scalar\)\s*\{\s*values\("([-0-9.eE]+)"\)} $bound]
  if { $start < 0 || ![regexp -start $start -indices $pattern $text match value] } {
    error "layout: no ${bound}_clock_tree_path on pin $pin of $found"
  }
  set next [string first "pin(" $text [expr { $start + 1 }]]
  if { $next >= 0 && $next < [lindex $match 0] } {
    error "layout: no ${bound}_clock_tree_path on pin $pin of $found"
  }
  return [string range $text {*}$value]
}

# Clock pins of the laid-out blocks and of the unit's own flip-flops
proc lrc_clock_sinks { } {
  set blocks {}
  set flops {}
  foreach pin [get_pins -of_objects [all_registers] -filter "is_clock"] {
    set master [[sta::sta_to_db_inst [get_cells -of_objects $pin]] getMaster]
    if { ![$master isBlock] } {
      lappend flops $pin
    } elseif { [$master getName] ni $::env(LRC_MACROS) } {
      lappend blocks $pin
    }
  }
  return [list $blocks $flops]
}

proc lrc_earliest_flop { flops } {
  set early ""
  foreach pin $flops {
    set arrival [get_property $pin arrival_min_rise]
    if { $arrival ne "" && ($early eq "" || $arrival < $earliest) } {
      set early $pin
      set earliest $arrival
    }
  }
  if { $early eq "" } {
    error "layout: no clock arrival at any flip-flop"
  }
  return $early
}

# Clock arrival at the first register inside a block, minus the arrival at
# the reference flip-flop, for each corner
proc lrc_block_lag { block reference } {
  set master [[sta::sta_to_db_inst [get_cells -of_objects $block]] getMaster]
  set lag {}
  foreach corner $::env(CORNERS) {
    set first [expr { [lrc_clock_arrival $block $corner]
                      + [lrc_block_tree_delay [$master getName] [get_property $block lib_pin_name] $corner min] }]
    dict set lag $corner [expr { $first - [lrc_clock_arrival $reference $corner] }]
  }
  return $lag
}

proc lrc_driving_pin { pin } {
  set net [get_nets -quiet -of_objects $pin]
  if { $net eq "" } {
    return ""
  }
  return [get_pins -quiet -of_objects $net -filter "direction==output"]
}

# Nets from the clock root down to a pin
proc lrc_nets_above { pin } {
  set nets {}
  while { [set driver [lrc_driving_pin $pin]] ne "" } {
    lappend nets [get_full_name [get_nets -of_objects $pin]]
    set inputs [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction==input"]
    if { [llength $inputs] != 1 } {
      break
    }
    set pin [lindex $inputs 0]
  }
  lappend nets [get_full_name [get_nets -of_objects $pin]]
  return $nets
}

# Top of the subtree that holds a flip-flop and no block clock pin
proc lrc_register_subtree { flop shared } {
  set load $flop
  while { [set driver [lrc_driving_pin $load]] ne ""
          && [get_full_name [get_nets -of_objects $load]] ni $shared } {
    set inputs [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction==input"]
    if { [llength $inputs] != 1 } {
      break
    }
    set load [lindex $inputs 0]
  }
  return $load
}

proc lrc_delay_clock { load } {
  set instance [sta::sta_to_db_inst [get_cells -of_objects $load]]
  set terminal [$instance findITerm [get_property $load lib_pin_name]]
  lassign [$terminal getAvgXY] placed x y
  if { !$placed } {
    lassign [$instance getLocation] x y
  }
  set micron [[ord::get_db_block] getDbUnitsPerMicron]
  set name lrc_clock_delay_$::lrc_clock_delay_count
  insert_buffer -buffer_cell $::lrc_clock_delay_cell -buffer_name $name \
    -net_name ${name}_net -load_pins $load \
    -location [list [expr { double($x) / $micron }] [expr { double($y) / $micron }]]
  incr ::lrc_clock_delay_count
  estimate_parasitics -placement
}

proc lrc_align_block_clocks { } {
  lassign [lrc_clock_sinks] blocks flops
  set shared {}
  foreach block $blocks {
    lappend shared {*}[lrc_nets_above $block]
  }
  set report [open $::env(REPORTS_DIR)/lrc_block_clocks.rpt w]

  # Unit registers later, one step at a time
  set step {}
  foreach corner $::env(CORNERS) {
    dict set step $corner 0.0
  }
  set register_delays 0
  while 1 {
    set reference [lrc_earliest_flop $flops]
    set worst {}
    foreach block $blocks {
      dict for {corner lag} [lrc_block_lag $block $reference] {
        if { ![dict exists $worst $corner] || $lag > [dict get $worst $corner] } {
          dict set worst $corner $lag
        }
      }
    }
    set later 1
    dict for {corner lag} $worst {
      if { $lag <= [dict get $step $corner] } {
        set later 0
      }
    }
    if { !$later } {
      break
    }
    if { $register_delays == 40 } {
      error "layout: block registers still see the clock late after 40 delay buffers"
    }
    set load [lrc_register_subtree $reference $shared]
    set before {}
    foreach corner $::env(CORNERS) {
      dict set before $corner [lrc_clock_arrival $reference $corner]
    }
    lrc_delay_clock $load
    foreach corner $::env(CORNERS) {
      dict set step $corner [expr { [lrc_clock_arrival $reference $corner] - [dict get $before $corner] }]
    }
    puts $report "register_delay [get_full_name $load] $step"
    incr register_delays
  }

  # Early blocks later, at their own clock pin
  set reference [lrc_earliest_flop $flops]
  foreach block $blocks {
    set block_delays 0
    while { [lindex [lsort -real [dict values [lrc_block_lag $block $reference]]] 0] < 0 } {
      if { $block_delays == 40 } {
        error "layout: [get_full_name $block] still sees the clock early after 40 delay buffers"
      }
      lrc_delay_clock $block
      incr block_delays
    }
    puts $report "block_delay [get_full_name $block] $block_delays"
  }

  puts $report "reference [get_full_name $reference]"
  foreach block $blocks {
    puts $report "lag [get_full_name $block] [lrc_block_lag $block $reference]"
  }
  close $report
  puts "layout: block clocks aligned with $::lrc_clock_delay_count delay buffers"
}

# Only a unit with blocks takes the alignment
if { [llength [lindex [lrc_clock_sinks] 0]] > 0 && [info commands lrc_flow_clock_tree_synthesis] eq "" } {
  rename clock_tree_synthesis lrc_flow_clock_tree_synthesis
  proc clock_tree_synthesis { args } {
    lrc_flow_clock_tree_synthesis {*}$args
    estimate_parasitics -placement
    lrc_align_block_clocks
  }
}

# Repair sees the reset release through the recovery and removal checks. The
# flow sources this file inside a procedure, so the variable is named globally.
set ::sta_recovery_removal_checks_enabled 1
source [file join [file dirname [info script]] layout_repair.tcl]

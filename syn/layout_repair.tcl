# Hold repair may add up to 60 % of the cells in buffers instead of the
# tool's 20 %. The pin-sized dies spread a small unit's registers over a wide
# core, and the clock skew that results needs more hold buffers than that.
rename repair_timing_helper lrc_flow_repair_timing_helper
proc repair_timing_helper { args } {
  if { [llength [info procs lrc_before_repair]] } {
    lrc_before_repair
  }
  lrc_flow_repair_timing_helper {*}$args -max_buffer_percent 60
}

# BANK COLUMNS
# Every SRAM macro has all of its signal pins on one side, on every M4 track
# of that stretch, and blocks M1 to M4 above it. Each bank is therefore
# stacked against one side of the core with its pins towards the middle, so
# that no wire has to cross a macro and the logic of both banks shares one
# channel. Bank 0 sits on the left (mirrored), bank 1 on the right.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr { [$core xMin] / double($units) }]
set core_right [expr { [$core xMax] / double($units) }]
set core_bottom [expr { [$core yMin] / double($units) }]
set core_top [expr { [$core yMax] / double($units) }]

# The macro pins sit on the M4 track pitch of 0.048 um from the macro origin,
# and rows are 0.27 um high, so each macro is placed on a multiple of 2.16 um
# in y and of one site (0.054 um) in x.
set pitch_y 2.16
set site_x 0.054
set gap 2.16

proc lrc_snap { value step } {
  return [expr { ceil($value / $step - 1e-6) * $step }]
}

# Columns 0 and 1 are the 256-bit macros, 2 to 4 the narrow ones holding the
# check bits. The narrow ones go between the wide ones.
set order {0 2 3 4 1}
set macros [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {g_bank\\?\[(\d+)\\?\].*g_column\\?\[(\d+)\\?\]} $name -> bank column] } {
    error "layout: macro $name is not a bank column of the posted data RAM"
  }
  dict set macros $bank $column $inst
}
if { [dict size $macros] != 2 } {
  error "layout: expected two RAM banks, found [dict size $macros]"
}

foreach bank {0 1} {
  set insts [dict get $macros $bank]
  if { [lsort [dict keys $insts]] ne [lsort $order] } {
    error "layout: bank $bank has columns [dict keys $insts], expected $order"
  }
  set height [expr { ([llength $order] - 1) * $gap }]
  foreach column $order {
    set master [[dict get $insts $column] getMaster]
    set height [expr { $height + [$master getHeight] / double($units) }]
  }
  set y [lrc_snap [expr { ($core_bottom + $core_top - $height) / 2.0 }] $pitch_y]
  foreach column [lreverse $order] {
    set inst [dict get $insts $column]
    set master [$inst getMaster]
    set width [expr { [$master getWidth] / double($units) }]
    if { $bank == 0 } {
      set x $core_left
      set orientation MY
    } else {
      set x [expr { $core_right - [lrc_snap $width $site_x] }]
      set orientation R0
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    set y [lrc_snap [expr { $y + [$master getHeight] / double($units) + $gap }] $pitch_y]
  }
}

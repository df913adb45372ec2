# Macro placement

# Place the lower-level blocks in columns from the bottom of the core and the
# SRAM macros in rows from its top, leaving the middle to the standard cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Leave a channel of 20 um around every macro. A segment has about 450 pins on
# each side and an SRAM macro 520 on its left side, which need that many tracks
# to leave the macro.
set channel 20.0
set gap_x [expr {2 * $halo_x + $channel}]
set gap_y [expr {2 * $halo_y + $channel}]

# Sort the macros by name within each kind
set blocks {}
set rams {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match fake* [$master getName]]} {
    lappend rams [$inst getName]
  } else {
    lappend blocks [$inst getName]
  }
}
set blocks [lsort -dictionary $blocks]
set rams [lsort -dictionary $rams]

# Fill rows left to right, stepping up or down a row when one is full
proc place_rows {names start_y direction} {
  upvar core_lx core_lx core_ux core_ux gap_x gap_x gap_y gap_y halo_x halo_x channel channel
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set x [expr {$core_lx + $halo_x + $channel}]
  set y $start_y
  set row_height 0.0
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set width [expr {double([$master getWidth]) / $dbu}]
    set height [expr {double([$master getHeight]) / $dbu}]
    if {$x + $width + $halo_x + $channel > $core_ux} {
      set x [expr {$core_lx + $halo_x + $channel}]
      set y [expr {$y + $direction * ($row_height + $gap_y)}]
      set row_height 0.0
    }
    set place_y [expr {$direction > 0 ? $y : $y - $height}]
    place_macro -macro_name $name -location [list $x $place_y] -orientation R0
    set x [expr {$x + $width + $gap_x}]
    set row_height [expr {max($row_height, $height)}]
  }
  return [expr {$y + $direction * $row_height}]
}

# Fill columns bottom to top, so that blocks with neighbouring names, such as
# the segments that share a row write register, stay close
proc place_columns {names start_y} {
  upvar core_lx core_lx core_ux core_ux gap_x gap_x gap_y gap_y halo_x halo_x channel channel
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  if {[llength $names] == 0} {
    return $start_y
  }
  set width 0.0
  set height 0.0
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set width [expr {max($width, double([$master getWidth]) / $dbu)}]
    set height [expr {max($height, double([$master getHeight]) / $dbu)}]
  }
  set start_x [expr {$core_lx + $halo_x + $channel}]
  set room [expr {$core_ux - $halo_x - $channel - $start_x + $gap_x}]
  set columns [expr {max(1, int($room / ($width + $gap_x)))}]
  set rows [expr {([llength $names] + $columns - 1) / $columns}]
  set index 0
  foreach name $names {
    set x [expr {$start_x + ($index / $rows) * ($width + $gap_x)}]
    set y [expr {$start_y + ($index % $rows) * ($height + $gap_y)}]
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    incr index
  }
  return [expr {$start_y + $rows * $height + ($rows - 1) * $gap_y}]
}

puts "pnr: placing [llength $blocks] blocks and [llength $rams] SRAM macros"
set blocks_top [place_columns $blocks [expr {$core_ly + $halo_y + $channel}]]
set rams_bottom [place_rows $rams [expr {$core_uy - $halo_y - $channel}] -1]

# Stop if the two groups of rows meet
if {$blocks_top + $gap_y > $rams_bottom} {
  error "pnr: the block rows reach $blocks_top um and the SRAM rows start at $rams_bottom um, so the core is too small"
}
puts [format "pnr: %.1f um of rows left to the standard cells" [expr {$rams_bottom - $blocks_top}]]

# Macro rows

# Place the lower-level blocks in rows from the bottom of the core and the
# SRAM macros in rows from its top, leaving the middle to the standard cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {2 * $halo_x + 2.0}]
set gap_y [expr {2 * $halo_y + 2.0}]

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
  upvar core_lx core_lx core_ux core_ux gap_x gap_x gap_y gap_y dbu dbu halo_x halo_x
  set block [ord::get_db_block]
  set x [expr {$core_lx + $halo_x}]
  set y $start_y
  set row_height 0.0
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set width [expr {double([$master getWidth]) / $dbu}]
    set height [expr {double([$master getHeight]) / $dbu}]
    if {$x + $width + $halo_x > $core_ux} {
      set x [expr {$core_lx + $halo_x}]
      set y [expr {$y + $direction * ($row_height + $gap_y)}]
      set row_height 0.0
    }
    set place_y [expr {$direction > 0 ? $y : $y - $height}]
    place_macro -macro_name $name -location [list $x $place_y] -orientation R0
    set x [expr {$x + $width + $gap_x}]
    set row_height [expr {max($row_height, $height)}]
  }
}

puts "pnr: placing [llength $blocks] blocks and [llength $rams] SRAM macros in rows"
place_rows $blocks [expr {$core_ly + $halo_y}] 1
place_rows $rams [expr {$core_uy - $halo_y}] -1

# Power grid of a level that places macros

# Connect every cell to the supplies
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# Sort the macros by the layer of their supply pins
set block_masters {}
set ram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$master getName]
  if {[string match fake* $name]} {
    dict set ram_masters $name 1
  } else {
    dict set block_masters $name $master
  }
}

# Find the top supply pin layer of the blocks below
set block_pin_level 0
dict for {name master} $block_masters {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set level [[$box getTechLayer] getRoutingLevel]
        set block_pin_level [expr {max($block_pin_level, $level)}]
      }
    }
  }
}

# Put the top straps one layer above the blocks' supply pins, at least on M7
set top_level [expr {max(7, $block_pin_level + 1)}]
set top_layer M$top_level
puts "pnr: blocks have supply pins up to M$block_pin_level, grid pins on $top_layer"

# Rails on M1 and M2, straps from M5 up to the top layer
define_pdn_grid -name core_grid -voltage_domains CORE -pins $top_layer
add_pdn_stripe -grid core_grid -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core_grid -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core_grid -layer M5 -width 0.12 -spacing 0.072 -pitch 2.16 -offset 1.50
add_pdn_stripe -grid core_grid -layer M6 -width 0.288 -spacing 0.096 -pitch 4.32 -offset 1.504
add_pdn_stripe -grid core_grid -layer M7 -width 0.288 -spacing 0.096 -pitch 8.64 -offset 2.0
if {$top_level >= 8} {
  add_pdn_stripe -grid core_grid -layer M8 -width 0.32 -spacing 0.08 -pitch 8.64 -offset 2.0
}
add_pdn_connect -grid core_grid -layers {M1 M2}
add_pdn_connect -grid core_grid -layers {M2 M5}
add_pdn_connect -grid core_grid -layers {M5 M6}
add_pdn_connect -grid core_grid -layers {M6 M7}
if {$top_level >= 8} {
  add_pdn_connect -grid core_grid -layers {M7 M8}
}

# Reach the blocks' own grid from the layer above its pins
set halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
if {[dict size $block_masters] > 0} {
  define_pdn_grid -macro -cells [dict keys $block_masters] -halo "$halo $halo" \
    -voltage_domains CORE -name block_grid
  add_pdn_connect -grid block_grid -layers [list M$block_pin_level M[expr {$block_pin_level + 1}]]
}

# The SRAM macros have their supply pins on M4
if {[dict size $ram_masters] > 0} {
  define_pdn_grid -macro -cells [dict keys $ram_masters] -halo "$halo $halo" \
    -voltage_domains CORE -name ram_grid
  add_pdn_connect -grid ram_grid -layers {M4 M5}
}

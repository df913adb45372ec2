# Buffering and hold repair of a stitched netlist before placement

set top $::env(REPAIR_TOP)
set netlist $::env(REPAIR_NETLIST)
set sdc $::env(REPAIR_SDC)
set out_dir $::env(REPAIR_OUT)
set models [string trim $::env(REPAIR_MODELS)]
set models_fast [string trim $::env(REPAIR_MODELS_FAST)]
set model_lefs [string trim $::env(REPAIR_LEFS)]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
define_corners slow fast

# Read the technology, the cells, the macros and the block abstracts
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39} {
  read_lef $platform/lef/$macro.lef
}
foreach lef $model_lefs {
  read_lef $lef
}

# Read the cells of each corner, macros last, then the block models.
# The RAM macros come with one corner only, so it serves both.
foreach {corner kind} {slow SS fast FF} {
  foreach group {SIMPLE AO OA INVBUF SEQ} {
    read_liberty -corner $corner [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_${kind}_nldm_*.lib*]] 0]
  }
  foreach macro {fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39} {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}
foreach model $models {
  read_liberty -corner slow $model
}
foreach model $models_fast {
  read_liberty -corner fast $model
}

# Link the stitched netlist flat
puts "repair_block: $top from [llength $netlist] files, models {$models} {$models_fast}"
foreach file $netlist {
  read_verilog $file
}
link_design $top
read_sdc $sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Write setup at the slow corner and hold at the fast corner
proc write_figures {file} {
  set handle [open $file w]
  puts $handle "worst slack [format %.4f [worst_slack -max -corner slow]]"
  puts $handle "tns [format %.4f [total_negative_slack -max -corner slow]]"
  puts $handle "worst hold slack [format %.4f [worst_slack -min -corner fast]]"
  puts $handle "hold tns [format %.4f [total_negative_slack -min -corner fast]]"
  puts $handle "cells [llength [get_cells *]]"
  close $handle
}

# Time the netlist as stitched
write_figures $out_dir/before_wns.rpt
report_checks -corner slow -group_path_count 1 -fields {fanout capacitance slew} > $out_dir/before_path.rpt
puts "repair_block: as stitched"
report_worst_slack -max

# Buffer every net that cells drive, then size the drivers of the nets into
# blocks, which the first pass leaves alone before placement
repair_design -pre_placement
repair_design
write_figures $out_dir/buffered_wns.rpt
puts "repair_block: after buffering"
report_worst_slack -max
report_worst_slack -min

# Pad the paths that miss hold. The repair works on both corners, so it also
# pads slow-corner misses, and it may not give up setup at the slow corner.
repair_timing -hold -hold_margin 0 -verbose
write_figures $out_dir/after_wns.rpt
report_design_area > $out_dir/area.rpt

# Time the repaired netlist
report_checks -corner slow -group_path_count 1 -fields {fanout capacitance slew} > $out_dir/after_path.rpt
report_checks -corner fast -path_delay min -group_path_count 1 -fields {fanout capacitance slew} \
  > $out_dir/after_hold_path.rpt
report_checks -corner slow -group_path_count 100000 -slack_max 0 -format end > $out_dir/after_misses.rpt
report_checks -corner fast -path_delay min -group_path_count 100000 -slack_max 0 -format end \
  > $out_dir/after_hold_misses.rpt
write_verilog $out_dir/repaired.v
puts "repair_block: after hold repair"
report_worst_slack -max
report_worst_slack -min
puts "repair_block: reports in $out_dir"

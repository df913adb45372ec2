# Slow-corner timing of a stitched netlist before and after its own buffering

set top $::env(REPAIR_TOP)
set netlist $::env(REPAIR_NETLIST)
set sdc $::env(REPAIR_SDC)
set out_dir $::env(REPAIR_OUT)
set models [string trim $::env(REPAIR_MODELS)]
set model_lefs [string trim $::env(REPAIR_LEFS)]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Read the technology, the cells, the macros and the block abstracts
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64} {
  read_lef $platform/lef/$macro.lef
}
foreach lef $model_lefs {
  read_lef $lef
}

# Read the slow-corner cells, macros last, then the block models
foreach group {SIMPLE AO OA INVBUF SEQ} {
  read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]] 0]
}
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}
foreach model $models {
  read_liberty $model
}

# Link the stitched netlist flat
puts "repair_block: $top from [llength $netlist] files, models {$models}"
foreach file $netlist {
  read_verilog $file
}
link_design $top
read_sdc $sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Time the netlist as stitched
report_worst_slack -max > $out_dir/before_wns.rpt
report_tns -max >> $out_dir/before_wns.rpt
report_checks -group_path_count 1 -fields {fanout capacitance slew} > $out_dir/before_path.rpt
puts "repair_block: as stitched"
report_worst_slack -max

# Buffer every net that cells drive, then size the drivers of the nets into
# blocks, which the first pass leaves alone before placement
repair_design -pre_placement
repair_design
report_design_area > $out_dir/area.rpt

# Time the buffered netlist
report_worst_slack -max > $out_dir/after_wns.rpt
report_tns -max >> $out_dir/after_wns.rpt
report_checks -group_path_count 1 -fields {fanout capacitance slew} > $out_dir/after_path.rpt
report_checks -group_path_count 100000 -slack_max 0 -format end > $out_dir/after_misses.rpt
report_failing_paths -format tsv -max_count 200 -file $out_dir/after_failing.tsv
write_verilog $out_dir/repaired.v
puts "repair_block: after buffering"
report_worst_slack -max
puts "repair_block: reports in $out_dir"

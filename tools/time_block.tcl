# Slow-corner timing of a stitched netlist, as written

lassign $argv top netlist sdc out_dir threads models near
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, the macros and the models of blocks
foreach group {SIMPLE AO OA INVBUF SEQ} {
  read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]] 0]
}
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39} {
  read_liberty $lib_dir/$macro.lib
}
foreach model $models {
  read_liberty $model
}
set_thread_count $threads

# Link the netlist as it stands
puts "time_block: $top from [llength $netlist] files, models {$models}"
read_rtl -top $top {*}$netlist
link_design -as_written $top
read_sdc $sdc

# Report the worst paths and every endpoint with less than the margin
report_worst_slack -max > $out_dir/wns.rpt
report_tns -max >> $out_dir/wns.rpt
report_checks -path_count 1 > $out_dir/worst_path.rpt
report_checks -path_count 50 -format end > $out_dir/endpoints.rpt
report_checks -group_path_count 10000000 -slack_max $near -format end > $out_dir/near.rpt

# List the port paths apart, since a worse path inside the level can hide them
report_checks -from [all_inputs] -group_path_count 10000000 -slack_max $near -format end > $out_dir/near_inputs.rpt
report_checks -to [all_outputs] -group_path_count 10000000 -slack_max $near -format end > $out_dir/near_outputs.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_worst_slack -max
puts "time_block: reports in $out_dir"

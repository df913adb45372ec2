# Slow-corner timing of a stitched netlist with the router's timer

set top $::env(ROUTER_TOP)
set netlist $::env(ROUTER_NETLIST)
set sdc $::env(ROUTER_SDC)
set out_dir $::env(ROUTER_OUT)
set models [string trim $::env(ROUTER_MODELS)]
set near $::env(ROUTER_NEAR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, macros last, then the block models
foreach group {SIMPLE AO OA INVBUF SEQ} {
  read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]] 0]
}
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39} {
  read_liberty $lib_dir/$macro.lib
}
foreach model $models {
  read_liberty $model
}

# Link from Liberty alone, which times the netlist without wires
puts "time_block_router: $top from [llength $netlist] files, models {$models}"
foreach file $netlist {
  read_verilog $file
}
link_design $top
read_sdc $sdc

# Write the figures in the form of the synthesis timing reports
set handle [open $out_dir/wns.rpt w]
puts $handle "worst slack [format %.4f [worst_slack -max]]"
puts $handle "tns [format %.4f [total_negative_slack -max]]"
close $handle

set handle [open $out_dir/worst_path.rpt w]
foreach path [find_timing_paths -path_delay max -group_path_count 1] {
  set end [get_full_name [get_property $path endpoint]]
  set start [get_full_name [get_property $path startpoint]]
  puts $handle "Endpoint $end, slack [format %.4f [get_property $path slack]]"
  puts $handle "Startpoint $start, rising edge of clk"
}
close $handle
report_checks -group_path_count 1 -fields {fanout capacitance slew} >> $out_dir/worst_path.rpt

# List every endpoint with less than the margin, and the port paths apart
proc write_paths {file paths} {
  set handle [open $file w]
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    set start [get_full_name [get_property $path startpoint]]
    puts $handle "Endpoint $end, slack [format %.4f [get_property $path slack]], from $start"
  }
  close $handle
}
write_paths $out_dir/near.rpt [find_timing_paths -path_delay max -group_path_count 10000000 -slack_max $near]
write_paths $out_dir/near_inputs.rpt \
  [find_timing_paths -path_delay max -from [all_inputs] -group_path_count 10000000 -slack_max $near]
write_paths $out_dir/near_outputs.rpt \
  [find_timing_paths -path_delay max -to [all_outputs] -group_path_count 10000000 -slack_max $near]

puts "time_block_router: worst slack [worst_slack -max], reports in $out_dir"

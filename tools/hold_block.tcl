# Fast-corner hold timing of a stitched netlist

set top $::env(HOLD_TOP)
set netlist $::env(HOLD_NETLIST)
set sdc $::env(HOLD_SDC)
set out_dir $::env(HOLD_OUT)
set models [string trim $::env(HOLD_MODELS)]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the fast-corner cells, the macros and the fast models of blocks.
# The RAM macros come with one corner only, so it serves here too.
foreach group {SIMPLE AO OA INVBUF SEQ} {
  read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_FF_nldm_*.lib*]] 0]
}
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39} {
  read_liberty $lib_dir/$macro.lib
}
foreach model $models {
  read_liberty $model
}

# Link from Liberty alone, without wires
puts "hold_block: $top from [llength $netlist] files, models {$models}"
foreach file $netlist {
  read_verilog $file
}
link_design $top
read_sdc $sdc

# Write the hold figures in the form of the setup reports
set handle [open $out_dir/hold_wns.rpt w]
puts $handle "worst slack [format %.4f [worst_slack -min]]"
puts $handle "tns [format %.4f [total_negative_slack -min]]"
close $handle

set handle [open $out_dir/hold_path.rpt w]
foreach path [find_timing_paths -path_delay min -group_path_count 1] {
  set end [get_full_name [get_property $path endpoint]]
  set start [get_full_name [get_property $path startpoint]]
  puts $handle "Endpoint $end, slack [format %.4f [get_property $path slack]]"
  puts $handle "Startpoint $start, rising edge of clk"
}
close $handle
report_checks -path_delay min -group_path_count 1 -fields {fanout capacitance slew} >> $out_dir/hold_path.rpt

# List every endpoint that misses hold with the start of its worst path
set handle [open $out_dir/hold_misses.rpt w]
foreach path [find_timing_paths -path_delay min -group_path_count 10000000 -slack_max 0] {
  set end [get_full_name [get_property $path endpoint]]
  set start [get_full_name [get_property $path startpoint]]
  puts $handle "Endpoint $end, slack [format %.4f [get_property $path slack]], from $start"
}
close $handle

puts "hold_block: worst hold slack [worst_slack -min], reports in $out_dir"

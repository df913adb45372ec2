# Extracted timing model of a block at the slow corner

set top $::env(MODEL_TOP)
set netlist $::env(MODEL_NETLIST)
set sdc $::env(MODEL_SDC)
set out $::env(MODEL_LIB)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, macros and the models below this block
foreach group {SIMPLE AO OA INVBUF SEQ} {
  read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]] 0]
}
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}
foreach model [split [string trim $::env(MODEL_BELOW)]] {
  if {$model ne ""} {
    read_liberty $model
  }
}

# Link, constrain and write the model
foreach file $netlist {
  read_verilog $file
}
link_design $top
read_sdc $sdc
write_timing_model -library_name $top -cell_name $top $out
puts "block_model: $top written to $out"

# Extracted timing models of a block at the slow and the fast corner

set top $::env(MODEL_TOP)
set netlist $::env(MODEL_NETLIST)
set sdc $::env(MODEL_SDC)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
define_corners slow fast

# Read the cells of each corner, the macros and the models below this block.
# The RAM macros come with one corner only, so it serves both.
foreach {corner kind} {slow SS fast FF} {
  foreach group {SIMPLE AO OA INVBUF SEQ} {
    read_liberty -corner $corner [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_${kind}_nldm_*.lib*]] 0]
  }
  foreach macro {fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39} {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}
foreach model [split [string trim $::env(MODEL_BELOW)]] {
  if {$model ne ""} {
    read_liberty -corner slow $model
  }
}
foreach model [split [string trim $::env(MODEL_BELOW_FAST)]] {
  if {$model ne ""} {
    read_liberty -corner fast $model
  }
}

# Link, constrain and write one model for each corner
foreach file $netlist {
  read_verilog $file
}
link_design $top
read_sdc $sdc
write_timing_model -corner slow -library_name $top -cell_name $top $::env(MODEL_LIB)
write_timing_model -corner fast -library_name ${top}_fast -cell_name $top $::env(MODEL_LIB_FAST)
puts "block_model: $top written to $::env(MODEL_LIB) and $::env(MODEL_LIB_FAST)"

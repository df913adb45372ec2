# One block of the hierarchical run, with its child blocks as black boxes

lassign $argv top file_list sdc out_dir threads parameters blackboxes
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, macros last
foreach group {SIMPLE AO OA INVBUF SEQ} {
  read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]] 0]
}
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39} {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# Split the file list into include folders, defines and sources
set includes {}
set defines {}
set sources {}
set handle [open $file_list]
set words {}
foreach line [split [read $handle] "\n"] {
  regsub {(//|#).*$} $line {} line
  lappend words {*}$line
}
close $handle

for {set i 0} {$i < [llength $words]} {incr i} {
  set word [lindex $words $i]
  if {[string match +incdir+* $word]} {
    foreach dir [lrange [split $word +] 2 end] {
      if {$dir ne ""} {lappend includes $dir}
    }
  } elseif {[string match +define+* $word]} {
    foreach define [lrange [split $word +] 2 end] {
      if {$define ne ""} {lappend defines $define}
    }
  } else {
    lappend sources $word
  }
}

set read_options [list -top $top -boxes_by_parameters]
foreach dir $includes {lappend read_options -include $dir}
foreach define $defines {lappend read_options -define $define}
foreach parameter $parameters {lappend read_options -parameter $parameter}
foreach module $blackboxes {
  if {$module ne $top} {lappend read_options -blackbox $module}
}
puts "synth_unit: $top, parameters {$parameters}"
read_rtl {*}$read_options {*}$sources

# Keep wide flop arrays such as the keybuild profiles out of macros
set_memory_limit 65536

# Keep stored values in their own polarity for equivalence checks
set_design_rules -same_polarity

read_sdc $sdc

# Buffer every net that reaches 8 or more register or macro pins. The
# stitched netlists are timed as they stand, and a net left to layout would
# be timed unbuffered there.
set_layout_estimate -figures {pin_trees 8}

# Synthesize with the stages that guide the equivalence checker
puts "synth_unit: synthesizing on $threads threads"
synthesize -stages $out_dir/stages

# Write the netlist, the reference and the reports
write_netlist $out_dir/net.v
write_reference -findings $out_dir/ref.findings $out_dir/ref.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 1 > $out_dir/worst_path.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_results
puts "synth_unit: $top written to $out_dir"

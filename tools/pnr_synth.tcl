# Synthesis of one layout level

lassign $argv top file_list parameters sdc out_dir threads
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

# Split the file list into include folders and sources
set includes {}
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  regsub {(//|#).*$} $line {} line
  foreach word $line {
    if {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {lappend includes $dir}
      }
    } else {
      lappend sources $word
    }
  }
}
close $handle

# Read the whole RTL with the level's parameters
set read_options [list -top $top]
foreach dir $includes {lappend read_options -include $dir}
foreach parameter $parameters {lappend read_options -parameter $parameter}
puts "pnr_synth: $top from [llength $sources] files, parameters {$parameters}"
read_rtl {*}$read_options {*}$sources

# Keep wide flop arrays such as the keybuild profiles out of macros
set_memory_limit 65536

# Keep stored values in their own polarity for the equivalence check
set_design_rules -same_polarity

# Let the level constraints source the block constraints in syn/
read_sdc -read_dir [file dirname $::env(DFC_SDC_BASE)] $sdc

# Synthesize with the stages that guide the equivalence checker
puts "pnr_synth: synthesizing on $threads threads"
synthesize -stages $out_dir/stages

# Write the netlist, the reference and the reports
write_netlist $out_dir/$top.v
write_reference -findings $out_dir/ref.findings $out_dir/ref.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 1 > $out_dir/worst_path.rpt
report_results
puts "pnr_synth: $top written to $out_dir"

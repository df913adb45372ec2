# Slow-corner synthesis with timing reports

lassign $argv top file_list sdc out_dir threads
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, macros last
foreach group {SIMPLE AO OA INVBUF SEQ} {
  read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]] 0]
}
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}

# Read the timing models of hard blocks laid out below this one
if {[info exists ::env(SYNTH_LIBS)]} {
  foreach lib $::env(SYNTH_LIBS) {
    read_liberty $lib
  }
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# Split the file list into include folders, parameters, defines and sources
set includes {}
set parameters {}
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
  } elseif {$word in {-I -D -G}} {
    incr i
    set value [lindex $words $i]
    switch -- $word {
      -I {lappend includes $value}
      -D {lappend defines $value}
      -G {lappend parameters $value}
    }
  } elseif {[regexp {^-([IDG])(.+)$} $word -> flag value]} {
    switch -- $flag {
      I {lappend includes $value}
      D {lappend defines $value}
      G {lappend parameters $value}
    }
  } else {
    lappend sources $word
  }
}

set read_options [list -top $top]
if {[info exists ::env(SYNTH_BOXES)]} {
  foreach module $::env(SYNTH_BOXES) {
    lappend read_options -blackbox $module
  }
}
foreach dir $includes {lappend read_options -include $dir}
foreach define $defines {lappend read_options -define $define}
foreach parameter $parameters {lappend read_options -parameter $parameter}
puts "synth: $top from [llength $sources] files, parameters {$parameters}"
read_rtl {*}$read_options {*}$sources

# Raise the memory limit for the keybuild profiles and the burst row buffer.
# They exceed the default 4,096 bits but must stay in flops, because they are
# copied whole or read in parallel in one cycle.
set_memory_limit 65536

# Keep stored values in their own polarity for equivalence checks
set_design_rules -same_polarity

read_sdc $sdc

# Synthesize
puts "synth: synthesizing on $threads threads"
synthesize

# Write the netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 1 > $out_dir/worst_path.rpt
report_checks -path_count 50 -format end > $out_dir/endpoints.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_results
puts "synth: netlist in $out_dir/$top.v, reports in $out_dir"

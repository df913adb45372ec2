# Timing repair after the clock tree

# Time the ports that face other units from the clock at one of the level's
# own flops, the one whose arrival at the slow corner is nearest the mean.
# Inside the parent the neighbouring unit's flops hang on the same tree, so
# their delays move to clk with that flop's clock pin as reference pin, which
# follows the tree at every corner. The flow's own repair after the clock tree
# is skipped in config.mk, because it would run before this hook.
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement
set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] == 0} {
  error "pnr: the level has no flops to time its unit ports from"
}
set arrivals {}
foreach pin $clock_pins {
  lappend arrivals [get_property $pin arrival_max_rise]
}
set mean [expr {[tcl::mathop::+ {*}$arrivals] / [llength $arrivals]}]
set reference [lindex $clock_pins 0]
set latency [lindex $arrivals 0]
foreach pin $clock_pins arrival $arrivals {
  if {abs($arrival - $mean) < abs($latency - $mean)} {
    set reference $pin
    set latency $arrival
  }
}
set reference_name [get_full_name $reference]
puts "pnr: unit ports timed from $reference_name, [format %.1f $latency] ps at the slow corner (mean [format %.1f $mean] ps)"

# Move every delay on clk_unit to the reference pin, reading them back from
# the constraints as the flow writes them
set constraints [file join $::env(RESULTS_DIR) 4_unit_ports.sdc]
write_sdc $constraints
set handle [open $constraints]
set moved 0
foreach line [split [read $handle] "\n"] {
  if {![string match *clk_unit* $line] || [string match "create_clock *" $line] ||
      [string match "set_clock_uncertainty *" $line]} {
    continue
  }
  if {![regexp {^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk_unit\}\] -(min|max) -add_delay \[get_ports \{(.+)\}\]$} \
        $line -> direction delay bound port]} {
    error "pnr: cannot parse '$line' in $constraints"
  }
  set_${direction}_delay -clock clk -reference_pin $reference -$bound $delay [get_ports $port]
  incr moved
}
close $handle
puts "pnr: $moved unit port delays moved to $reference_name"

# Repair setup as the flow would
repair_timing_helper -setup
set cells_before_hold [llength [get_cells *]]

# Repair hold in up to four passes, each allowed to double the cells, then
# legalize them. On resolve_rx the flow's own repair stopped at its limit of
# 20 %.
for {set pass 1} {$pass <= 4} {incr pass} {
  set slack [worst_slack -min]
  if {$slack >= $::env(HOLD_SLACK_MARGIN)} {
    break
  }
  puts "pnr: hold repair pass $pass from [format %.1f $slack] ps"
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
    -warn_on_max_buffer_count
}
set hold_cells [expr {[llength [get_cells *]] - $cells_before_hold}]
puts "pnr: hold repair added $hold_cells cells"
detailed_placement
check_placement -verbose

# Keep both figures for the level summary
set handle [open [file join $::env(REPORTS_DIR) level_cts.rpt] w]
puts $handle [format "unit_latency_ps %.1f" $latency]
puts $handle "hold_cells $hold_cells"
close $handle

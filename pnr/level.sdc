# Layout level constraints

# Take the clock, the unit defaults and the block's port groups
source $::env(DFC_SDC_BASE)

# Replace the unit defaults by the level's budgets, one line each of
# direction, port pattern and maximum delay in ps
if {[info exists ::env(DFC_BUDGETS)] && $::env(DFC_BUDGETS) ne ""} {
  foreach {direction pattern delay} $::env(DFC_BUDGETS) {
    set ports [get_ports $pattern]
    if {[llength $ports] == 0} {
      error "level.sdc: the budget names no port $pattern"
    }
    switch -- $direction {
      input {set_input_delay -clock clk -max $delay $ports}
      output {set_output_delay -clock clk -max $delay $ports}
      default {error "level.sdc: unknown budget direction $direction"}
    }
  }
}

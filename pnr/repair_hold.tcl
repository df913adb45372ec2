# Hold repair after the clock tree

# Repair hold in up to four passes, each allowed to double the cells, then
# legalize them. Every input port of a level laid out alone needs a delay
# chain as deep as the clock tree. On resolve_rx the flow's own repair stopped
# at its limit of 20 %, and the update hop registers 3,700 inputs with 7,400
# cells.
estimate_parasitics -placement
for {set pass 1} {$pass <= 4} {incr pass} {
  set slack [worst_slack -min]
  if {$slack >= $::env(HOLD_SLACK_MARGIN)} {
    break
  }
  puts "pnr: hold repair pass $pass from [format %.1f $slack] ps"
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
    -warn_on_max_buffer_count
}
detailed_placement
check_placement -verbose

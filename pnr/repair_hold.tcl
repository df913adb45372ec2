# Hold repair after the clock tree

# Let hold repair add up to 60 % more cells, then legalize them. Every input
# port of a level laid out alone needs a delay chain as deep as the clock
# tree, and on resolve_rx the flow's own repair stopped at its limit of 20 %.
puts "pnr: repairing hold with up to 60 % more cells"
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose

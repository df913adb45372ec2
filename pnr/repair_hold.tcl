# Hold repair after the clock tree

# Let hold repair add up to six times the level's cells, then legalize them.
# Every input port of a level laid out alone needs a delay chain as deep as
# the clock tree. On resolve_rx the flow's own repair stopped at its limit of
# 20 %, and the update hop registers 3,700 inputs with 7,400 cells.
puts "pnr: repairing hold with up to 600 % more cells"
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 600 -warn_on_max_buffer_count
detailed_placement
check_placement -verbose

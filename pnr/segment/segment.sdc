# Wildcard segment constraints

# Core clock in ps, as for the whole block
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port drive and load, in fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Minimum delays
#
# A launching flop at the fast corner gives 30 ps with no logic after it, and
# a capturing flop needs 20 ps of hold with no logic before it.
set_input_delay -clock clk -min 30 [all_inputs -no_clocks]
set_output_delay -clock clk -min -20 [all_outputs]

# Lookup key
#
# The key leaves a keybuild register and is routed over all the segments of
# the stage, so it is given a third of the period.
set_input_delay -clock clk -max 1040 [get_ports {lookup key*}]

# Row writes
#
# The update decode of the stage selects the segment ahead of the route, so
# the write port is given 40 percent of the period.
set_input_delay -clock clk -max 1250 [get_ports {row_write row* rule_mask*}]

# Visibility
#
# The epoch selects one of the two visibility registers of the stage in
# front of the route.
set_input_delay -clock clk -max 1040 [get_ports {visible*}]

# Segment result
#
# The stage selects each position's segment and encodes the lowest hit
# before its register, so the registered result leaves half the period.
set_output_delay -clock clk -max 1560 [get_ports {seg_hit seg_rule*}]

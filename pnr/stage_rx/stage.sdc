# Lookup stage constraints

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

# Header chain
#
# Stages are chained register to register. The sending stage keeps a fifth of
# the period for its clock-to-output and the route, and the receiving stage
# gets the rest for its key build.
set chain_in [get_ports {in_valid in_upd in_meta* in_hv* in_cls* in_ls*}]
set chain_out [get_ports {out_valid out_upd out_meta* out_hv* out_cls* out_ls*}]
set_input_delay -clock clk -max 625 $chain_in
set_output_delay -clock clk -max 2500 $chain_out

# Update bus
#
# The update unit registers the bus and routes it across the core to every
# stage, which decodes it and answers ready in the same cycle. The route in
# and the update unit's accept logic each get a third of the period.
set upd_in [get_ports {upd_valid upd_target* upd_stage* upd_op* upd_addr* upd_vis_we*
  upd_vis_val* upd_mask* upd_data* view_copy view_copy_epoch vq_target* vq_stage* vq_addr*}]
set_input_delay -clock clk -max 1040 $upd_in
set_output_delay -clock clk -max 1040 [get_ports {upd_ready upd_rsp_valid upd_rsp_data* vq_vis*}]

# Stash count
#
# The count is registered and read by the register block, half a period away.
set_output_delay -clock clk -max 1560 [get_ports {stash_count*}]

# Reset
#
# The reset comes from a synchronizer beside the core. It is a false path
# until placement buffers it, which the layout does from placement on.
set reset_ports [get_ports rst]
set_input_delay -clock clk -max 600 $reset_ports
set_false_path -from $reset_ports

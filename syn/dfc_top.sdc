# Daphnite-FC timing constraints

# Core clock, in ps like every time below
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# A layout level that is timed alone names in unit_clock a virtual copy of
# clk for the ports that face other units (see the unit defaults below)
if {![info exists unit_clock]} {
  set unit_clock clk
}
if {$unit_clock ne "clk"} {
  create_clock -name $unit_clock -period $clock_period
}

# Reserve 60 ps for the jitter of the clock source. Skew is left to the
# clock tree estimate before layout and to the real tree after it.
set_clock_uncertainty -setup 60 [get_clocks [lsort -unique [list clk $unit_clock]]]
set_clock_uncertainty -hold 20 [get_clocks [lsort -unique [list clk $unit_clock]]]

# Port drive and load, in fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Unit defaults
#
# These apply when a single unit is synthesized with this file, and are
# replaced port by port below for dfc_top. Inside the core a unit port faces
# a neighbouring unit, so a fifth of the period covers the neighbour's
# clock-to-output and the wire between the two.
set unit_delay 625
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set_input_delay -clock $unit_clock -max $unit_delay $unit_inputs
set_input_delay -clock $unit_clock -min 30 $unit_inputs
set_output_delay -clock $unit_clock -max $unit_delay $unit_outputs
set_output_delay -clock $unit_clock -min -20 $unit_outputs

# The groups below name the ports of dfc_top and the same ports of dfc_core
# (s_rx_cmd_tdata and s_cmd_tdata), so that a core is timed alone as it is
# within the block. A unit port of one of these names is wired straight to
# the block's port.
#
# Every minimum input delay below is 30 ps, the fastest clock-to-output of a
# launching flop at the fast corner with no logic after it. Every minimum
# output delay is -20 ps, the hold time of a capturing flop with no logic
# before it.

# Resets
#
# The resets come from reset synchronizers in the clk domain, placed beside
# the block.
set reset_ports [get_ports -quiet {por rst rx_rst tx_rst}]
set_input_delay -clock clk -max 600 $reset_ports
set_input_delay -clock clk -min 30 $reset_ports

# Frame taps
#
# The taps are driven straight from the MAC receive registers in the packet
# datapath, which is placed next to the block. The 800 ps cover their
# clock-to-output and the route into the block.
set tap_ports [get_ports -quiet {s_*_port*_t* s_port*_t*}]
set_input_delay -clock clk -max 800 $tap_ports
set_input_delay -clock clk -min 30 $tap_ports

# Time bus
#
# The PTP time register fans out to both instances and to every ingress
# compare, so its route is long. Allow a third of the period.
set time_ports [get_ports -quiet {time_ns*}]
set_input_delay -clock clk -max 1040 $time_ports
set_input_delay -clock clk -min 30 $time_ports

# Command ring
#
# The command beats come from the output register of the host DMA ring,
# which sits further away than the datapath.
set cmd_in_ports [get_ports -quiet {s_*_cmd_tvalid s_*_cmd_tdata* s_*_cmd_tlast s_cmd_tvalid s_cmd_tdata* s_cmd_tlast}]
set_input_delay -clock clk -max 1040 $cmd_in_ports
set_input_delay -clock clk -min 30 $cmd_in_ports

# The DMA engine needs a third of the period to act on the ring's ready.
# Note that ready depends on the command beat in the same cycle, so the path
# from s_*_cmd_tdata to s_*_cmd_tready gets what the two budgets leave.
set cmd_out_ports [get_ports -quiet {s_*_cmd_tready s_cmd_tready}]
set_output_delay -clock clk -max 1040 $cmd_out_ports
set_output_delay -clock clk -min -20 $cmd_out_ports

# Completions
#
# The completion sink may decode its ready from FIFO state in the same cycle,
# so ready arrives at 40 percent of the period.
set cpl_in_ports [get_ports -quiet {m_*_cpl_tready m_cpl_tready}]
set_input_delay -clock clk -max 1250 $cpl_in_ports
set_input_delay -clock clk -min 30 $cpl_in_ports

set cpl_out_ports [get_ports -quiet {m_*_cpl_tvalid m_*_cpl_tdata* m_cpl_tvalid m_cpl_tdata*}]
set_output_delay -clock clk -max 1040 $cpl_out_ports
set_output_delay -clock clk -min -20 $cpl_out_ports

# Results
#
# The result record goes to the editor input register in the packet
# datapath, next to the block. dfc_result drives the record under the names
# m_res_valid and m_res_data.
set res_ports [get_ports -quiet {m_*_res_t* m_res_t* m_res_valid m_res_data*}]
set_output_delay -clock clk -max 800 $res_ports
set_output_delay -clock clk -min -20 $res_ports

# Register port
#
# The AXI4-Lite interconnect decodes addresses and arbitrates in the cycle,
# so both directions get 40 percent of the period.
set axil_in_ports [get_ports -quiet -filter {direction == input} {s_*_axil_* s_axil_*}]
set_input_delay -clock clk -max 1250 $axil_in_ports
set_input_delay -clock clk -min 30 $axil_in_ports

set axil_out_ports [get_ports -quiet -filter {direction == output} {s_*_axil_* s_axil_*}]
set_output_delay -clock clk -max 1250 $axil_out_ports
set_output_delay -clock clk -min -20 $axil_out_ports

# Interrupts
#
# The interrupt controller is far from the block, so the level output gets
# half the period.
set irq_ports [get_ports -quiet {rx_irq tx_irq irq}]
set_output_delay -clock clk -max 1560 $irq_ports
set_output_delay -clock clk -min -20 $irq_ports

# Reset exception
#
# Before placement the resets reach thousands of flops with no buffer tree,
# so their timing is meaningless and would hide the data paths. Set
# DFC_TIME_RESETS in the environment from placement on to time them.
if {![info exists ::env(DFC_TIME_RESETS)] && [llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# Clock for extracted timing models

# The model holds only the block's own delays and checks. Port delays come
# from the constraints of the block that places it.
create_clock -name clk -period 3125 [get_ports clk]

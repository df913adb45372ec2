# Two-port RAM read data against an ideal memory

# The macro form is proved at 8 words of 520 bits (14 macro columns) and the
# flop form at 8 words of 16 bits. Each macro task checks the read data of two
# macro columns, because PDR on all 520 bits at once takes several minutes.
# Together the tasks cover every bit.

[tasks]
bits_0
bits_78
bits_156
bits_234
bits_312
bits_390
bits_468
flop

[options]
mode prove
# Write traces with Yosys sim, because smtbmc cannot replay a trace through
# the macro words mapped to flops
vcd_sim on

[engines]
abc pdr

[script]
bits_0: read_slang -I . -G DEPTH=8 -G WIDTH=520 -G CHECK_LOW=0 -G CHECK_BITS=78 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
bits_78: read_slang -I . -G DEPTH=8 -G WIDTH=520 -G CHECK_LOW=78 -G CHECK_BITS=78 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
bits_156: read_slang -I . -G DEPTH=8 -G WIDTH=520 -G CHECK_LOW=156 -G CHECK_BITS=78 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
bits_234: read_slang -I . -G DEPTH=8 -G WIDTH=520 -G CHECK_LOW=234 -G CHECK_BITS=78 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
bits_312: read_slang -I . -G DEPTH=8 -G WIDTH=520 -G CHECK_LOW=312 -G CHECK_BITS=78 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
bits_390: read_slang -I . -G DEPTH=8 -G WIDTH=520 -G CHECK_LOW=390 -G CHECK_BITS=78 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
bits_468: read_slang -I . -G DEPTH=8 -G WIDTH=520 -G CHECK_LOW=468 -G CHECK_BITS=52 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
flop: read_slang -I . -G DEPTH=8 -G WIDTH=16 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
prep -flatten -top dfc_ram_1r1w_formal
# Keep only the macros behind the checked bits, and of those only the words
# that the wrapper addresses. The wrapper's wide cells are split into gates
# first, because each of them would keep every macro.
chformal -cover -remove
techmap
opt_expr -keepdc
opt_clean
memory_map -formal
opt_expr -keepdc
opt_clean

[files]
rtl/include/dfc_defs.vh
dv/models/fakeram7_2048x39.v
rtl/ram/dfc_ram_1r1w.v
dv/formal/dfc_ram_1r1w_formal.sv

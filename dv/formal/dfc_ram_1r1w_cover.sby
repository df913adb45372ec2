# Two-port RAM reachable cases, both forms

[tasks]
macro
flop

[options]
mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
macro: read_slang -I . -G DEPTH=8 -G WIDTH=520 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
flop: read_slang -I . -G DEPTH=8 -G WIDTH=16 --top dfc_ram_1r1w_formal fakeram7_2048x39.v dfc_ram_1r1w.v dfc_ram_1r1w_formal.sv
prep -flatten -top dfc_ram_1r1w_formal

[files]
rtl/include/dfc_defs.vh
dv/models/fakeram7_2048x39.v
rtl/ram/dfc_ram_1r1w.v
dv/formal/dfc_ram_1r1w_formal.sv

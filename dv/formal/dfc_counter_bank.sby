# Counter bank proofs with four counters: against a sequential model, bounded,
# and the count step for every counter value

[tasks]
model
count_step

[options]
model: mode bmc
model: depth 10
count_step: mode prove
count_step: depth 1

[engines]
smtbmc bitwuzla

[script]
model: read_slang -I . -G COUNTERS=4 -G ADDER=0 --top dfc_counter_bank_formal dfc_ram_1r1w.v dfc_reset_copy.v dfc_counter_bank.v dfc_counter_bank_formal.sv
count_step: read_slang -I . -G COUNTERS=4 -G ADDER=1 --top dfc_counter_bank_formal dfc_ram_1r1w.v dfc_reset_copy.v dfc_counter_bank.v dfc_counter_bank_formal.sv
prep -flatten -top dfc_counter_bank_formal

[files]
rtl/include/dfc_defs.vh
rtl/ram/dfc_ram_1r1w.v
rtl/core/dfc_reset_copy.v
rtl/core/dfc_counter_bank.v
dv/formal/dfc_counter_bank_formal.sv

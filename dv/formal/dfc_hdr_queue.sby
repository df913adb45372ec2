# Header queue proof

[tasks]
any_pop
slot_pace

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
any_pop: read_slang -I . -G SLOT_PACE=0 --top dfc_hdr_queue_formal dfc_hdr_queue.v dfc_hdr_queue_formal.sv
slot_pace: read_slang -I . -G SLOT_PACE=1 --top dfc_hdr_queue_formal dfc_hdr_queue.v dfc_hdr_queue_formal.sv
prep -flatten -top dfc_hdr_queue_formal

[files]
rtl/include/dfc_defs.vh
rtl/core/dfc_hdr_queue.v
dv/formal/dfc_hdr_queue_formal.sv

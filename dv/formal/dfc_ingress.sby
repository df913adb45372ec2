# Ingress slot schedule proof

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top dfc_ingress_formal dfc_reset_tail.v dfc_tap_capture.v dfc_hdr_queue.v dfc_ingress.v dfc_ingress_formal.sv
prep -flatten -top dfc_ingress_formal

[files]
rtl/include/dfc_defs.vh
rtl/core/dfc_reset_tail.v
rtl/core/dfc_tap_capture.v
rtl/core/dfc_hdr_queue.v
rtl/core/dfc_ingress.v
dv/formal/dfc_ingress_formal.sv

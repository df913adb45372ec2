# Meter bucket proof: the split step with its fraction carry taken a cycle ahead gives the tokens, caps and enough flags of a step on whole token words, by induction

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top dfc_meter_bucket_formal dfc_prefix_add.v dfc_meter_bucket.v dfc_meter_bucket_formal.sv
prep -flatten -top dfc_meter_bucket_formal

[files]
rtl/include/dfc_defs.vh
rtl/core/dfc_prefix_add.v
rtl/core/dfc_meter_bucket.v
dv/formal/dfc_meter_bucket_formal.sv

# Update bus hop proof, two hops and three units

[tasks]
marker
any_cycle

[options]
mode prove
marker: depth 20
any_cycle: depth 6

[engines]
smtbmc bitwuzla

[script]
marker: read_slang -I . -G MARKER=1 --top dfc_update_hop_formal dfc_reset_copy.v dfc_update_hop.v dfc_update_hop_formal.sv
any_cycle: read_slang -I . -G MARKER=0 --top dfc_update_hop_formal dfc_reset_copy.v dfc_update_hop.v dfc_update_hop_formal.sv
prep -flatten -top dfc_update_hop_formal

[files]
rtl/include/dfc_defs.vh
rtl/core/dfc_reset_copy.v
rtl/core/dfc_update_hop.v
dv/formal/dfc_update_hop_formal.sv

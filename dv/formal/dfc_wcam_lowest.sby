# Lowest set bit encoder proof, at the widths that the wildcard memory uses

[tasks]
rules
positions_rx
positions_tx

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
rules: read_slang -G INDEX_W=6 --top dfc_wcam_lowest_formal dfc_wcam_lowest.v dfc_wcam_lowest_formal.sv
positions_rx: read_slang -G INDEX_W=4 --top dfc_wcam_lowest_formal dfc_wcam_lowest.v dfc_wcam_lowest_formal.sv
positions_tx: read_slang -G INDEX_W=3 --top dfc_wcam_lowest_formal dfc_wcam_lowest.v dfc_wcam_lowest_formal.sv
prep -flatten -top dfc_wcam_lowest_formal

[files]
rtl/core/dfc_wcam_lowest.v
dv/formal/dfc_wcam_lowest_formal.sv

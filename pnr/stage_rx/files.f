+incdir+rtl/include
-G STAGE=0
-G NUM_STAGES=4
-G WC_RULES=1024
-G EX_BUCKETS=1024
rtl/core/dfc_reset_copy.v
rtl/ram/dfc_ram_sp.v
rtl/ram/dfc_ram_1r1w.v
rtl/core/dfc_keybuild.v
rtl/core/dfc_crc.v
rtl/core/dfc_exact_table.v
rtl/core/dfc_exact_stash.v
rtl/core/dfc_exact.v
rtl/core/dfc_wcam_lowest.v
rtl/core/dfc_wcam_segment.v
rtl/core/dfc_wcam.v
rtl/core/dfc_resolve.v
rtl/core/dfc_update_hop.v
rtl/core/dfc_stage.v

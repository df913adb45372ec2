+incdir+rtl/include
rtl/ram/dfc_ram_sp.v
rtl/core/dfc_wcam_lowest.v
rtl/core/dfc_wcam_segment.v

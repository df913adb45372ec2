+incdir+rtl/include
rtl/ram/dfc_ram_sp.v
rtl/core/dfc_reset_copy.v
rtl/core/dfc_wcam_lowest.v
rtl/core/dfc_wcam_segment.v
rtl/core/dfc_wcam.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_ram_checker.sv
dv/checkers/dfc_wcam_checker.sv
dv/checkers/dfc_wcam_segment_checker.sv
dv/unit/wcam/tb_wcam.sv

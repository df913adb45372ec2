+incdir+rtl/include
rtl/ram/dfc_ram_sp.v
rtl/core/dfc_reset_copy.v
rtl/core/dfc_toeplitz.v
rtl/core/dfc_rss.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_ram_checker.sv
dv/checkers/dfc_rss_checker.sv
dv/unit/rss/rss_toeplitz.c
dv/unit/rss/tb_rss.sv

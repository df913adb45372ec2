+incdir+rtl/include
rtl/ram/dfc_ram_sp.v
rtl/core/dfc_reset_copy.v
rtl/core/dfc_crc.v
rtl/core/dfc_exact_table.v
rtl/core/dfc_exact_stash.v
rtl/core/dfc_exact.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_ram_checker.sv
dv/checkers/dfc_exact_checker.sv
dv/unit/exact/exact_crc.c
dv/unit/exact/tb_exact.sv

+incdir+rtl/include
rtl/core/dfc_reset_copy.v
rtl/core/dfc_lpm_table.v
rtl/core/dfc_range_table.v
rtl/core/dfc_compress.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_compress_checker.sv
dv/unit/compress/tb_compress.sv

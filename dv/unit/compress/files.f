+incdir+rtl/include
rtl/core/dfc_lpm_table.v
rtl/core/dfc_range_table.v
rtl/core/dfc_compress.v
dv/checkers/dfc_compress_checker.sv
dv/unit/compress/tb_compress.sv

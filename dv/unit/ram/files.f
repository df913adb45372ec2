+incdir+rtl/include
rtl/ram/dfc_ram_sp.v
rtl/ram/dfc_ram_1r1w.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/models/fakeram7_2048x39.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_ram_checker.sv

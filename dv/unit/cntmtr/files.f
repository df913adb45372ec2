+incdir+rtl/include
rtl/ram/dfc_ram_sp.v
rtl/ram/dfc_ram_1r1w.v
rtl/core/dfc_reset_copy.v
rtl/core/dfc_counter_bank.v
rtl/core/dfc_prefix_add.v
rtl/core/dfc_meter_refill.v
rtl/core/dfc_meter_bucket.v
rtl/core/dfc_meter.v
rtl/core/dfc_fifo.v
rtl/core/dfc_len_fix.v
rtl/core/dfc_cntmtr.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/models/fakeram7_2048x39.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_ram_checker.sv
dv/checkers/dfc_cntmtr_checker.sv
dv/checkers/dfc_counter_bank_checker.sv
dv/checkers/dfc_meter_checker.sv
dv/unit/cntmtr/tb_cntmtr.sv

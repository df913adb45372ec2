-f rtl/dfc_top.f
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/models/fakeram7_2048x39.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_ram_checker.sv
dv/checkers/dfc_compress_checker.sv
dv/checkers/dfc_parser_checker.sv
dv/checkers/dfc_exact_checker.sv
dv/checkers/dfc_wcam_checker.sv
dv/checkers/dfc_wcam_segment_checker.sv
dv/checkers/dfc_resolve_checker.sv
dv/checkers/dfc_stage_checker.sv
dv/checkers/dfc_keybuild_checker.sv
dv/checkers/dfc_rss_checker.sv
dv/checkers/dfc_pipe_checker.sv
dv/checkers/dfc_cntmtr_checker.sv
dv/checkers/dfc_counter_bank_checker.sv
dv/checkers/dfc_meter_checker.sv
dv/checkers/dfc_update_checker.sv
dv/checkers/dfc_update_mover_checker.sv
dv/checkers/dfc_ingress_checker.sv
dv/checkers/dfc_update_hop_checker.sv
dv/checkers/dfc_core_checker.sv
dv/checkers/dfc_regs_checker.sv
dv/checkers/dfc_axil_checker.sv
dv/checkers/dfc_axis_checker.sv
dv/unit/core/tb_core.sv

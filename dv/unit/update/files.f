+incdir+rtl/include
rtl/core/dfc_reset_copy.v
rtl/core/dfc_reset_tail.v
rtl/core/dfc_axis_slice.v
rtl/core/dfc_update_decode.v
rtl/core/dfc_update_burst_buf.v
rtl/core/dfc_update_wc_writer.v
rtl/core/dfc_update_mover.v
rtl/core/dfc_update_exact.v
rtl/core/dfc_update_seq.v
rtl/core/dfc_fifo.v
rtl/core/dfc_update.v
rtl/core/dfc_update_hop.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_update_checker.sv
dv/checkers/dfc_update_mover_checker.sv
dv/checkers/dfc_update_hop_checker.sv
dv/unit/update/tb_update.sv

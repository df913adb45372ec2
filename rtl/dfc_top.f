+incdir+rtl/include
rtl/ram/dfc_ram_sp.v
rtl/ram/dfc_ram_1r1w.v
rtl/core/dfc_reset_copy.v
rtl/core/dfc_reset_tail.v
rtl/core/dfc_tap_capture.v
rtl/core/dfc_hdr_queue.v
rtl/core/dfc_ingress.v
rtl/core/dfc_parse_pick.v
rtl/core/dfc_parse_l2.v
rtl/core/dfc_parse_ip.v
rtl/core/dfc_parse_ext.v
rtl/core/dfc_parse_l4.v
rtl/core/dfc_parse_tunnel.v
rtl/core/dfc_parse_tunnel_ext.v
rtl/core/dfc_parser.v
rtl/core/dfc_lpm_table.v
rtl/core/dfc_range_table.v
rtl/core/dfc_compress.v
rtl/core/dfc_keybuild.v
rtl/core/dfc_crc.v
rtl/core/dfc_exact_table.v
rtl/core/dfc_exact_stash.v
rtl/core/dfc_exact.v
rtl/core/dfc_wcam_lowest.v
rtl/core/dfc_wcam_segment.v
rtl/core/dfc_wcam.v
rtl/core/dfc_resolve.v
rtl/core/dfc_update_hop.v
rtl/core/dfc_stage.v
rtl/core/dfc_axis_slice.v
rtl/core/dfc_update_decode.v
rtl/core/dfc_update_burst_buf.v
rtl/core/dfc_update_wc_writer.v
rtl/core/dfc_update_mover.v
rtl/core/dfc_update_exact.v
rtl/core/dfc_update_seq.v
rtl/core/dfc_fifo.v
rtl/core/dfc_update.v
rtl/core/dfc_pipe.v
rtl/core/dfc_toeplitz.v
rtl/core/dfc_rss.v
rtl/core/dfc_counter_bank.v
rtl/core/dfc_prefix_add.v
rtl/core/dfc_meter_refill.v
rtl/core/dfc_meter_bucket.v
rtl/core/dfc_meter.v
rtl/core/dfc_len_fix.v
rtl/core/dfc_cntmtr.v
rtl/core/dfc_result.v
rtl/core/dfc_regs.v
rtl/core/dfc_core.v
rtl/dfc_top.v

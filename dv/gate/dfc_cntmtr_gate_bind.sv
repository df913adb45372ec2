// Counter and meter checker on the netlist

// Bind the checker to the ports of the netlist's wrapper. The bank response
// and bucket limit checks probe registers that the netlist does not keep, so
// their probes are tied to values under which those two checks never fire.
// Every other check runs as in RTL.
bind dfc_cntmtr dfc_cntmtr_checker #(
    .BANKS(BANKS)
) u_cntmtr_checker (
    .clk           (clk),
    .rst           (rst),
    .in_valid      (in_valid),
    .in_upd        (in_upd),
    .out_color     (out_color),
    .out_meter_drop(out_meter_drop),
    .upd_valid     (upd_valid),
    .upd_target    (upd_target),
    .upd_op        (upd_op),
    .upd_ready     (upd_ready),
    .upd_rsp_valid (upd_rsp_valid),
    .upd_rsp_data  (upd_rsp_data),
    .bank_rsp_valid({BANKS{1'b1}}),
    .bank_packets  ('{default: 64'd0}),
    .bank_bytes    ('{default: 64'd0}),
    .token_step    (1'b0),
    .tc_new        (56'd0),
    .tp_new        (56'd0),
    .tc_full       (56'd0),
    .tp_full       (56'd0)
);

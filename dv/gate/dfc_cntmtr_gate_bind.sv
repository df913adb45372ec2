// Counter and meter checker on the netlist

`include "dfc_defs.vh"

// Bind the checker to the ports of the netlist's wrapper. The reset copy,
// bank response, bucket limit, frame end queue, held update and length fix
// checks probe registers and wires that the netlist does not keep, so their
// probes are tied to values under which those checks never fire. The copy
// checks are turned off, and the checker rebuilds the unit copy from the port
// reset for every other check.
bind dfc_cntmtr dfc_cntmtr_checker #(
    .BANKS        (BANKS),
    .END_DEPTH    ((L + 1) / 3),
    .FILL_W       ($clog2((L + 1) / 3 + 1) + 1),
    .LOOKUP_OFFSET(L - `DFC_POST_LAT - `DFC_RESULT_LAT),
    .PROBE_COPIES (1'b0)
) u_cntmtr_checker (
    .clk           (clk),
    .rst_port      (rst),
    .rst           (rst),
    .rst_len_fix   (rst),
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
    .tp_full       (56'd0),
    .end_valid     (end_valid),
    .end_push      (2'b00),
    .end_pop       (2'b00),
    .end_fill0     ('0),
    .end_fill1     ('0),
    .held          (2'b00),
    .held_create   (2'b00),
    .held_release  (2'b00),
    .fix_valid     (1'b0),
    .fix_meter_v   (1'b0),
    .fix_color     (2'b00)
);

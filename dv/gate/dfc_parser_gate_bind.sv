// Parser checker on the netlist

// Bind the checker to the ports of the netlist's wrapper. The netlist keeps
// no name for the unit's reset copy, so the copy check is turned off and the
// checker rebuilds the copy from the port reset for every other check.
bind dfc_parser dfc_parser_checker #(
    .PROBE_COPY(1'b0)
) u_parser_checker (
    .clk      (clk),
    .rst_port (rst),
    .rst      (rst),
    .in_valid (in_valid),
    .in_upd   (in_upd),
    .in_meta  (in_meta),
    .out_valid(out_valid),
    .out_upd  (out_upd),
    .out_hv   (out_hv),
    .out_meta (out_meta)
);

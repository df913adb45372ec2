// Delay line checker

`include "dfc_defs.vh"

module dfc_pipe_checker #(
    parameter int DEPTH         = 7,
    parameter int RESET_DEPTH   = `DFC_RST_UNIT_DEPTH,
    // Registers from acceptance at the ingress to the post section in the
    // transmit instance, which has the fewest
    parameter int LOOKUP_OFFSET = `DFC_L(1) - `DFC_POST_LAT - `DFC_RESULT_LAT
) (
    input logic clk,
    input logic rst_port,
    input logic rst,
    input logic in_valid,
    input logic in_upd,
    input logic out_valid,
    input logic out_upd
);

  int failures = 0;

  // Bound the copy by the offset
  if (RESET_DEPTH > LOOKUP_OFFSET) begin : g_unit_too_deep
    $error("%m: reset copy depth %0d above the lookup offset %0d", RESET_DEPTH, LOOKUP_OFFSET);
  end

  // Keep the port reset and the markers of the last cycles
  int unsigned                 cycles_run = 0;
  logic        [RESET_DEPTH:1] port_history;
  logic        [      DEPTH:1] valid_history;
  logic        [      DEPTH:1] upd_history;

  always_ff @(posedge clk) begin
    if (cycles_run <= RESET_DEPTH) cycles_run <= cycles_run + 1;
    port_history <= (port_history << 1) | RESET_DEPTH'(rst_port);
  end

  // Hold the check off also at the edge where the copy falls, because
  // disable iff reads the copy after that edge while the check samples the
  // last reset cycle
  logic rst_last_reg = 1'b1;

  always_ff @(posedge clk) rst_last_reg <= rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_history <= '0;
      upd_history   <= '0;
    end else begin
      valid_history <= {valid_history[DEPTH-1:1], in_valid};
      upd_history   <= {upd_history[DEPTH-1:1], in_upd};
    end
  end

  // Reset copy
  reset_copy_delay :
  assert property (@(posedge clk) cycles_run > RESET_DEPTH |-> rst == port_history[RESET_DEPTH])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, RESET_DEPTH);
  end

  // Markers leave exactly DEPTH cycles after they enter
  markers_delayed :
  assert property (@(posedge clk) disable iff (rst || rst_last_reg || cycles_run <= RESET_DEPTH)
                   out_valid == valid_history[DEPTH] && out_upd == upd_history[DEPTH])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: valid %0b and upd %0b are not the inputs of %0d cycles before", out_valid, out_upd,
           DEPTH);
  end

endmodule

bind dfc_pipe dfc_pipe_checker #(
    .DEPTH(DEPTH)
) u_pipe_checker (
    .clk      (clk),
    .rst_port (rst),
    .rst      (rst_unit),
    .in_valid (in_valid),
    .in_upd   (in_upd),
    .out_valid(out_valid),
    .out_upd  (out_upd)
);

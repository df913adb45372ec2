// Lookup stage checker

`include "dfc_defs.vh"

module dfc_stage_checker #(
    parameter int STAGE = 0,
    // Registers from the port reset to the stage input: the ingress issue register, the parser,
    // compress and the stages ahead on the lookup path, and the decode queue, sequencer state, bus
    // register and stage hop on the update bus
    parameter int LOOKUP_OFFSET = `DFC_ING_LAT + `DFC_PARSE_LAT + `DFC_CMP_LAT +
        `DFC_STAGE_LAT * STAGE,
    parameter int UPDATE_OFFSET = 4
) (
    input logic clk,
    input logic rst_port,
    input logic rst,
    input logic in_valid,
    input logic in_upd,
    input logic out_valid,
    input logic out_upd,
    input logic wc_lookup,
    input logic wc_hit,
    input logic ex_hit,
    input logic resolve_lookup,
    input logic resolve_upd
);

  localparam int LAT = `DFC_STAGE_LAT;
  localparam int RSV_AT = `DFC_KB_LAT + `DFC_WC_LAT;
  localparam int UNIT_DEPTH = `DFC_RST_UNIT_DEPTH;

  int   failures = 0;

  // A unit is in reset while the port reset or its own copy is high, and the
  // copy holds no known value before the first edge. Hold the checks off one
  // cycle longer, because disable iff reads the current value, and at the
  // edge that samples the unit's last reset cycle the copy has already fallen.
  logic in_reset;
  logic in_reset_reg = 1'b1;

  always_ff @(posedge clk) begin
    in_reset_reg <= rst_port || rst;
  end

  assign in_reset = rst_port || rst || in_reset_reg;

  default clocking @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // Count a failure here and in the shared package
  function automatic void fail();
    failures++;
    dfc_check_pkg::count_failure();
  endfunction

  // Reset copy of the carry pipes
  if (UNIT_DEPTH > LOOKUP_OFFSET || UNIT_DEPTH > UPDATE_OFFSET) begin : g_unit_depth
    $error(
        "stage: reset copy depth %0d exceeds the offset %0d or %0d",
        UNIT_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    if (cycles <= UNIT_DEPTH) cycles <= cycles + 1;
  end

  glue_reset_copy :
  assert property (disable iff (1'b0) (cycles >= UNIT_DEPTH) |-> rst == $past(rst_port, UNIT_DEPTH))
  else begin
    fail();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, UNIT_DEPTH);
  end

  // Marker history, cleared by reset as the carry pipes are
  logic [        LAT-1:0] valid_history;
  logic [        LAT-1:0] upd_history;
  logic [`DFC_WC_LAT-1:0] lookup_history;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_history  <= '0;
      upd_history    <= '0;
      lookup_history <= '0;
    end else begin
      valid_history  <= {valid_history[LAT-2:0], in_valid};
      upd_history    <= {upd_history[LAT-2:0], in_upd};
      lookup_history <= {lookup_history[`DFC_WC_LAT-2:0], wc_lookup};
    end
  end

  // Headers and update slots cross the stage in exactly its latency
  markers_cross_stage :
  assert property ((out_valid == valid_history[LAT-1]) && (out_upd == upd_history[LAT-1]))
  else begin
    fail();
    $error("%m: output markers valid %0b upd %0b do not follow the inputs", out_valid, out_upd);
  end

  // The resolve unit meets the update slot at its own position
  resolve_marker_position :
  assert property (resolve_upd == upd_history[RSV_AT-1])
  else begin
    fail();
    $error("%m: resolve marker %0b is not the stage input of %0d cycles before", resolve_upd,
           RSV_AT);
  end

  // The resolve unit takes the wildcard result with its lookup and the exact
  // result one cycle later
  resolve_lookup_follows_wcam :
  assert property (resolve_lookup == lookup_history[`DFC_WC_LAT-1])
  else begin
    fail();
    $error("%m: resolve lookup %0b is not the wcam lookup of %0d cycles before", resolve_lookup,
           `DFC_WC_LAT);
  end

  wildcard_hit_at_resolve :
  assert property (wc_hit |-> resolve_lookup)
  else begin
    fail();
    $error("%m: wildcard hit with no lookup at the resolve input");
  end

  exact_hit_at_resolve :
  assert property (ex_hit |-> $past(resolve_lookup))
  else begin
    fail();
    $error("%m: exact hit with no lookup at the resolve input a cycle before");
  end

endmodule

bind dfc_stage dfc_stage_checker #(
    .STAGE(STAGE)
) u_stage_checker (
    .clk           (clk),
    .rst_port      (rst),
    .rst           (rst_glue),
    .in_valid      (in_valid),
    .in_upd        (in_upd),
    .out_valid     (out_valid),
    .out_upd       (out_upd),
    .wc_lookup     (kb_lookup),
    .wc_hit        (wc_hit),
    .ex_hit        (ex_hit),
    .resolve_lookup(lookup_pipe_reg[RSV_AT-WC_AT-1]),
    .resolve_upd   (upd_pipe_reg[RSV_AT-1])
);

// Key build checker

`include "dfc_defs.vh"

module dfc_keybuild_checker #(
    parameter int STAGE = 0,
    // Registers from the port reset to the keybuild input (stage cycle 0): the ingress issue
    // register, the parser, compress and the stages ahead on the lookup path, and the decode
    // queue, sequencer state, bus register and stage hop on the update bus
    parameter int LOOKUP_OFFSET = `DFC_ING_LAT + `DFC_PARSE_LAT + `DFC_CMP_LAT +
        `DFC_STAGE_LAT * STAGE,
    parameter int UPDATE_OFFSET = 4
) (
    input logic       clk,
    input logic       rst_port,
    input logic       rst,
    input logic [1:0] rst_profiles,
    input logic       lookup,
    input logic       upd,
    input logic       out_lookup,
    input logic       out_upd
);

  localparam int UNIT_DEPTH = `DFC_RST_UNIT_DEPTH;
  localparam int GROUP_DEPTH = `DFC_RST_GROUP_DEPTH;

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

  // Reset copies
  if (UNIT_DEPTH > LOOKUP_OFFSET || UNIT_DEPTH > UPDATE_OFFSET) begin : g_unit_depth
    $error(
        "keybuild: reset copy depth %0d exceeds the offset %0d or %0d",
        UNIT_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  if (GROUP_DEPTH > LOOKUP_OFFSET || GROUP_DEPTH > UPDATE_OFFSET) begin : g_group_depth
    $error(
        "keybuild: profile reset depth %0d exceeds the offset %0d or %0d",
        GROUP_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    if (cycles <= GROUP_DEPTH) cycles <= cycles + 1;
  end

  unit_reset_copy :
  assert property (disable iff (1'b0) (cycles >= UNIT_DEPTH) |-> rst == $past(rst_port, UNIT_DEPTH))
  else begin
    fail();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, UNIT_DEPTH);
  end

  profile_reset_copies :
  assert property (disable iff (1'b0) (cycles >= GROUP_DEPTH) |-> rst_profiles == {2{$past(
      rst_port, GROUP_DEPTH
  )}})
  else begin
    fail();
    $error("%m: profile reset copies %b are not the port reset of %0d cycles before", rst_profiles,
           GROUP_DEPTH);
  end

  // Input history, cleared by reset as the markers are
  logic [1:0] lookup_history;
  logic [1:0] upd_history;

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_history <= '0;
      upd_history    <= '0;
    end else begin
      lookup_history <= {lookup_history[0], lookup};
      upd_history    <= {upd_history[0], upd};
    end
  end

  // Markers leave two cycles after they enter
  markers_follow_input :
  assert property ((out_lookup == lookup_history[1]) && (out_upd == upd_history[1]))
  else begin
    fail();
    $error("%m: output markers lookup %0b upd %0b do not follow the inputs", out_lookup, out_upd);
  end

endmodule

bind dfc_keybuild dfc_keybuild_checker #(
    .STAGE(STAGE)
) u_keybuild_checker (
    .clk         (clk),
    .rst_port    (rst),
    .rst         (rst_unit),
    .rst_profiles(rst_profiles),
    .lookup      (lookup),
    .upd         (upd),
    .out_lookup  (out_lookup),
    .out_upd     (out_upd)
);

// Resolve checker

`include "dfc_defs.vh"

module dfc_resolve_checker #(
    parameter int STAGE = 0,
    // Registers from the port reset to the resolve input (stage cycle 6): the ingress issue
    // register, the parser, compress and the stages ahead on the lookup path, and the decode
    // queue, sequencer state, bus register and stage hop on the update bus
    parameter int LOOKUP_OFFSET = `DFC_ING_LAT + `DFC_PARSE_LAT + `DFC_CMP_LAT +
        `DFC_STAGE_LAT * STAGE + `DFC_KB_LAT + `DFC_WC_LAT,
    parameter int UPDATE_OFFSET = 4
) (
    input logic clk,
    input logic rst_port,
    input logic rst,

    input logic                 lookup,
    input logic                 upd,
    input logic [`DFC_LS_W-1:0] ls,
    input logic [`DFC_LS_W-1:0] out_ls,

    input logic                       upd_valid,
    input logic [     `DFC_TGT_W-1:0] upd_target,
    input logic [                1:0] upd_stage,
    input logic [  `DFC_UPD_OP_W-1:0] upd_op,
    input logic [`DFC_UPD_ADDR_W-1:0] upd_addr,
    input logic                       upd_ready,
    input logic                       upd_rsp_valid,
    input logic [ `DFC_UPD_RSP_W-1:0] upd_rsp_data,
    input logic                       view_copy,

    input logic                  req_valid,
    input logic                  write_actions,
    input logic                  write_default,
    input logic                  ram_lookup,
    input logic [           3:1] lookup_markers,
    input logic [           1:0] upd_vis_we,
    input logic [`DFC_ACT_W-1:0] upd_action,
    input logic [`DFC_ACT_W-1:0] defaults      [2*`DFC_GROUPS]
);

  localparam int LAT = `DFC_RSV_LAT;
  localparam int GROUPS = `DFC_GROUPS;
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

  // Reset copy
  if (UNIT_DEPTH > LOOKUP_OFFSET || UNIT_DEPTH > UPDATE_OFFSET) begin : g_unit_depth
    $error(
        "resolve: reset copy depth %0d exceeds the offset %0d or %0d",
        UNIT_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    if (cycles <= UNIT_DEPTH) cycles <= cycles + 1;
  end

  unit_reset_copy :
  assert property (disable iff (1'b0) (cycles >= UNIT_DEPTH) |-> rst == $past(rst_port, UNIT_DEPTH))
  else begin
    fail();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, UNIT_DEPTH);
  end

  // Input history
  logic [      LAT-1:0] lookup_history;
  logic [      LAT-1:0] known_history;
  logic                 ready_last;
  logic [`DFC_LS_W-1:0] ls_history     [LAT];
  logic                 ls_known;

  // Slots from before reset may carry unknown state in simulation
  always_ff @(posedge clk) begin
    ls_history[0] <= ls;
    for (int s = 1; s < LAT; s++) ls_history[s] <= ls_history[s-1];
  end

  assign ls_known = !$isunknown(ls_history[LAT-1]);

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_history <= '0;
      known_history  <= '0;
      ready_last     <= 1'b0;
    end else begin
      lookup_history <= {lookup_history[LAT-2:0], lookup};
      known_history  <= {known_history[LAT-2:0], 1'b1};
      ready_last     <= upd_ready;
    end
  end

  // Slot markers
  markers_follow_lookup :
  assert property (lookup_markers == lookup_history[2:0])
  else begin
    fail();
    $error("%m: lookup markers %b do not follow the lookups %b", lookup_markers,
           lookup_history[2:0]);
  end

  // A default write stores the request that was transferred
  localparam int GROUP_W = $clog2(GROUPS);

  logic [   GROUP_W-1:0] taken_group;
  logic [           1:0] taken_vis_we;
  logic [`DFC_ACT_W-1:0] taken_action;
  logic                  default_written;

  always_ff @(posedge clk) begin
    if (upd_ready) begin
      taken_group  <= upd_addr[GROUP_W-1:0];
      taken_vis_we <= upd_vis_we;
      taken_action <= upd_action;
    end
    default_written <= write_default && !rst;
  end

  default_write_stored :
  assert property (default_written |->
      (!taken_vis_we[0] || defaults[{1'b0, taken_group}] == taken_action) &&
      (!taken_vis_we[1] || defaults[{1'b1, taken_group}] == taken_action))
  else begin
    fail();
    $error("%m: default of group %0d is not the transferred action %h", taken_group, taken_action);
  end

  lookup_upd_exclusive :
  assert property (!(lookup && upd))
  else begin
    fail();
    $error("%m: lookup and upd set together at the input");
  end

  // Update handshake
  ready_only_at_marker :
  assert property (upd_ready == (upd_valid && upd_target == `DFC_TGT_RESOLVE &&
                                 upd_stage == STAGE[1:0] && upd))
  else begin
    fail();
    $error("%m: upd_ready %0b with valid %0b target %0d stage %0d marker %0b", upd_ready,
           upd_valid, upd_target, upd_stage, upd);
  end

  request_follows_ready :
  assert property (req_valid == ready_last)
  else begin
    fail();
    $error("%m: request not carried one cycle behind the handshake");
  end

  action_write_aligned :
  assert property (upd_ready && upd_op == `DFC_UOP_ACT_WRITE |-> upd_addr[1:0] == 2'b00)
  else begin
    fail();
    $error("%m: ACT_WRITE index %0d is not a multiple of 4", upd_addr[10:0]);
  end

  no_response :
  assert property (!upd_rsp_valid && upd_rsp_data == '0)
  else begin
    fail();
    $error("%m: response driven by a unit without read ops");
  end

  // The action RAM port is free in the update slot
  write_in_free_slot :
  assert property (write_actions |-> !ram_lookup)
  else begin
    fail();
    $error("%m: action write met a lookup at the RAM");
  end

  // Fixed latency, and headers without a lookup pass unchanged
  pass_through :
  assert property (known_history[LAT-1] && !lookup_history[LAT-1] && ls_known |->
                   out_ls == ls_history[LAT-1])
  else begin
    fail();
    $error("%m: lookup state changed for a header not looked up here");
  end

  // A drop is terminal
  drop_ends_lookups :
  assert property (lookup_history[LAT-1] && out_ls[`DFC_LS_FATE+:2] == `DFC_FATE_DROP |->
                   !out_ls[`DFC_LS_ACTIVE])
  else begin
    fail();
    $error("%m: header still active after a drop");
  end

  // Defaults
  logic defaults_zero;

  always_comb begin
    defaults_zero = 1'b1;
    for (int g = 0; g < 2 * GROUPS; g++) begin
      if (defaults[g] != '0) defaults_zero = 1'b0;
    end
  end

  empty_after_reset :
  assert property (@(posedge clk) disable iff (cycles <= UNIT_DEPTH) $fell(rst) |-> defaults_zero)
  else begin
    fail();
    $error("%m: a group default is not 0 right after reset");
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_copy
    view_copy_default :
    assert property (view_copy && !write_default |=> defaults[g] == defaults[GROUPS+g])
    else begin
      fail();
      $error("%m: default copies of group %0d differ after a view copy", g);
    end
  end

endmodule

bind dfc_resolve dfc_resolve_checker #(
    .STAGE(STAGE)
) u_resolve_checker (
    .clk           (clk),
    .rst_port      (rst),
    .rst           (rst_unit),
    .lookup        (lookup),
    .upd           (upd),
    .ls            (ls),
    .out_ls        (out_ls),
    .upd_valid     (upd_valid),
    .upd_target    (upd_target),
    .upd_stage     (upd_stage),
    .upd_op        (upd_op),
    .upd_addr      (upd_addr),
    .upd_ready     (upd_ready),
    .upd_rsp_valid (upd_rsp_valid),
    .upd_rsp_data  (upd_rsp_data),
    .view_copy     (view_copy),
    .req_valid     (req_valid_reg),
    .write_actions (write_actions),
    .write_default (write_default),
    .ram_lookup    (lookup_1_reg),
    .lookup_markers({lookup_3_reg, lookup_2_reg, lookup_1_reg}),
    .upd_vis_we    (upd_vis_we),
    .upd_action    (upd_data[`DFC_ACT_W-1:0]),
    .defaults      (default_reg)
);

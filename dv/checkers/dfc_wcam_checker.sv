// Wildcard memory checker

`include "dfc_defs.vh"

module dfc_wcam_checker #(
    parameter STAGE = 0,
    parameter WC_RULES = 1024,
    // Registers from the port reset to the wcam's first input (the early marker in stage cycle 1):
    // the ingress issue register, the parser, compress and the stages ahead on the lookup path,
    // and the decode queue, sequencer state, bus register and stage hop on the update bus
    parameter LOOKUP_OFFSET = `DFC_ING_LAT + `DFC_PARSE_LAT + `DFC_CMP_LAT +
        `DFC_STAGE_LAT * STAGE + 1,
    parameter UPDATE_OFFSET = 4
) (
    input logic                                                           clk,
    input logic                                                           rst_port,
    input logic                                                           rst,
    input logic [(WC_RULES/`DFC_WC_SEG_RULES+`DFC_WC_SPARE_SEGS+5)/6-1:0] rst_group,
    input logic                                                           lookup,
    input logic                                                           upd,
    input logic                                                           upd_early,
    input logic                                                           epoch,
    input logic [                                      `DFC_WC_KEY_W-1:0] key,
    input logic                                                           wc_hit,
    input logic [                                                   10:0] wc_index,
    input logic                                                           upd_valid,
    input logic [                                         `DFC_TGT_W-1:0] upd_target,
    input logic [                                                    1:0] upd_stage,
    input logic [                                      `DFC_UPD_OP_W-1:0] upd_op,
    input logic [                                    `DFC_UPD_ADDR_W-1:0] upd_addr,
    input logic [                                                    1:0] upd_vis_we,
    input logic [                                    `DFC_UPD_MASK_W-1:0] upd_mask,
    input logic                                                           upd_ready,
    input logic                                                           upd_rsp_valid,
    input logic [                                     `DFC_UPD_RSP_W-1:0] upd_rsp_data,
    input logic [                                         `DFC_TGT_W-1:0] vq_target,
    input logic [                                                    1:0] vq_stage,
    input logic [                                    `DFC_UPD_ADDR_W-1:0] vq_addr,
    input logic [                                2*`DFC_WC_SEG_RULES-1:0] vq_vis,
    input logic                                                           view_copy,
    input logic [  (WC_RULES/`DFC_WC_SEG_RULES+`DFC_WC_SPARE_SEGS)*5-1:0] map0,
    input logic [  (WC_RULES/`DFC_WC_SEG_RULES+`DFC_WC_SPARE_SEGS)*5-1:0] map1,
    input logic                                                           lookup_s5,
    input logic [                     (WC_RULES/`DFC_WC_SEG_RULES)*5-1:0] map_s5,
    input logic [      WC_RULES/`DFC_WC_SEG_RULES+`DFC_WC_SPARE_SEGS-1:0] seg_hit,
    input logic [  (WC_RULES/`DFC_WC_SEG_RULES+`DFC_WC_SPARE_SEGS)*6-1:0] seg_rule,
    input logic [      WC_RULES/`DFC_WC_SEG_RULES+`DFC_WC_SPARE_SEGS-1:0] seg_hit_rx,
    input logic [  (WC_RULES/`DFC_WC_SEG_RULES+`DFC_WC_SPARE_SEGS)*6-1:0] seg_rule_rx,
    input logic [      WC_RULES/`DFC_WC_SEG_RULES+`DFC_WC_SPARE_SEGS-1:0] row_write,
    input logic [                                                    1:0] apply_vis_we,
    input logic                                                           apply_swap
);

  localparam SEGMENTS = WC_RULES / `DFC_WC_SEG_RULES + `DFC_WC_SPARE_SEGS;
  localparam SEG_W = 5;
  localparam RULE_W = $clog2(`DFC_WC_SEG_RULES);
  localparam ROW_W = $clog2(`DFC_WC_ROWS);
  localparam POSITIONS = WC_RULES / `DFC_WC_SEG_RULES;
  localparam INDEX_W = SEG_W + RULE_W;
  localparam GROUPS = (SEGMENTS + 5) / 6;
  localparam UNIT_DEPTH = `DFC_RST_UNIT_DEPTH;
  localparam GROUP_DEPTH = `DFC_RST_GROUP_DEPTH;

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

  // Count a failure here and in the shared package
  function automatic void fail();
    failures++;
    dfc_check_pkg::count_failure();
  endfunction

  // Reset copies
  if (UNIT_DEPTH > LOOKUP_OFFSET || UNIT_DEPTH > UPDATE_OFFSET) begin : g_unit_depth
    $error(
        "wcam: reset copy depth %0d exceeds the offset %0d or %0d",
        UNIT_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  if (GROUP_DEPTH > LOOKUP_OFFSET || GROUP_DEPTH > UPDATE_OFFSET) begin : g_group_depth
    $error(
        "wcam: group reset depth %0d exceeds the offset %0d or %0d",
        GROUP_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    if (cycles <= GROUP_DEPTH) cycles <= cycles + 1;
  end

  a_unit_reset_copy :
  assert property (@(posedge clk) (cycles >= UNIT_DEPTH) |-> rst == $past(rst_port, UNIT_DEPTH))
  else begin
    fail();
    $error("wcam: unit reset copy %0b is not the port reset of %0d cycles before", rst, UNIT_DEPTH);
  end

  a_group_reset_copy :
  assert property (@(posedge clk) (cycles >= GROUP_DEPTH) |-> rst_group == {GROUPS{$past(
      rst_port, GROUP_DEPTH
  )}})
  else begin
    fail();
    $error("wcam: group reset copies %b are not the port reset of %0d cycles before", rst_group,
           GROUP_DEPTH);
  end

  wire addressed = upd_valid && upd_early && (upd_target == `DFC_TGT_WCAM) &&
      (upd_stage == STAGE[1:0]);
  wire vq_addressed = (vq_target == `DFC_TGT_WCAM) && (vq_stage == STAGE[1:0]);

  // Check that a map copy is a permutation of the physical segments
  function automatic bit is_permutation(input logic [SEGMENTS*SEG_W-1:0] map);
    logic [SEGMENTS-1:0] seen;
    seen = '0;
    for (int position = 0; position < SEGMENTS; position++) begin
      if (map[position*SEG_W+:SEG_W] >= SEGMENTS) return 1'b0;
      seen[map[position*SEG_W+:SEG_W]] = 1'b1;
    end
    return &seen;
  endfunction

  // Hit and index of the lowest position whose segment hits
  function automatic logic [INDEX_W:0] lowest_rule(input logic [SEGMENTS-1:0] hits,
                                                   input logic [SEGMENTS*RULE_W-1:0] rules,
                                                   input logic [POSITIONS*SEG_W-1:0] map);
    logic [INDEX_W:0] result;
    logic [SEG_W-1:0] segment;
    result = '0;
    for (int position = POSITIONS - 1; position >= 0; position--) begin
      segment = map[position*SEG_W+:SEG_W];
      if ((segment < SEGMENTS) && hits[segment]) begin
        result = {1'b1, segment, rules[segment*RULE_W+:RULE_W]};
      end
    end
    return result;
  endfunction

  // Handshake
  a_ready_when_addressed :
  assert property (@(posedge clk) disable iff (in_reset) upd_ready == addressed)
  else begin
    fail();
    $error("wcam: upd_ready %0b does not follow the addressed request", upd_ready);
  end

  a_no_lookup_in_update_slot :
  assert property (@(posedge clk) disable iff (in_reset) !(lookup && upd))
  else begin
    fail();
    $error("wcam: lookup and upd marker in the same cycle");
  end

  a_early_marker :
  assert property (@(posedge clk) disable iff (in_reset) upd_early |=> upd)
  else begin
    fail();
    $error("wcam: early marker not followed by the upd marker");
  end

  // An op taken with the early marker lands in the update slot, between the
  // header ahead of the slot and the header behind it
  a_row_write_in_slot :
  assert property (@(posedge clk) disable iff (in_reset) (row_write != '0) |-> upd && !lookup)
  else begin
    fail();
    $error("wcam: row write outside the update slot");
  end

  a_view_change_in_slot :
  assert property (@(posedge clk) disable iff (in_reset) (apply_vis_we != 2'b00) || apply_swap |-> upd)
  else begin
    fail();
    $error("wcam: visibility or map change outside the update slot");
  end

  a_applied_after_accept :
  assert property (@(posedge clk) disable iff (in_reset)
      upd_ready && (upd_op == `DFC_UOP_WC_ROW) |=> $onehot(
      row_write
  ))
  else begin
    fail();
    $error("wcam: accepted row write not applied in the next cycle");
  end

  a_no_response :
  assert property (@(posedge clk) disable iff (in_reset) !upd_rsp_valid && (upd_rsp_data == '0))
  else begin
    fail();
    $error("wcam: response driven although wcam has no read op");
  end

  a_known_controls :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {lookup, upd, upd_valid, view_copy}
  ))
  else begin
    fail();
    $error("wcam: unknown control input");
  end

  a_known_lookup :
  assert property (@(posedge clk) disable iff (in_reset) lookup |-> !$isunknown({epoch, key}))
  else begin
    fail();
    $error("wcam: unknown epoch or key on a lookup");
  end

  // Update arguments
  a_known_op :
  assert property (@(posedge clk) disable iff (in_reset)
      upd_ready |-> (upd_op == `DFC_UOP_WC_ROW) || (upd_op == `DFC_UOP_WC_VIS) ||
                    (upd_op == `DFC_UOP_WC_SEGSWAP))
  else begin
    fail();
    $error("wcam: unknown update op %0d", upd_op);
  end

  a_segment_in_range :
  assert property (@(posedge clk) disable iff (in_reset)
      upd_ready && (upd_op != `DFC_UOP_WC_SEGSWAP) |->
      !$isunknown(
      {upd_addr, upd_mask, upd_vis_we}
  ) && (upd_addr[ROW_W+:SEG_W] < SEGMENTS))
  else begin
    fail();
    $error("wcam: update segment %0d out of range", upd_addr[ROW_W+:SEG_W]);
  end

  a_swap_in_range :
  assert property (@(posedge clk) disable iff (in_reset)
      upd_ready && (upd_op == `DFC_UOP_WC_SEGSWAP) |->
      (upd_addr[0+:SEG_W] < SEGMENTS) && (upd_addr[SEG_W+:SEG_W] < SEGMENTS))
  else begin
    fail();
    $error("wcam: swap position out of range");
  end

  // Segment maps
  a_map0_permutation :
  assert property (@(posedge clk) disable iff (in_reset) is_permutation(map0))
  else begin
    fail();
    $error("wcam: epoch 0 segment map is not a permutation");
  end

  a_map1_permutation :
  assert property (@(posedge clk) disable iff (in_reset) is_permutation(map1))
  else begin
    fail();
    $error("wcam: epoch 1 segment map is not a permutation");
  end

  // Results
  a_hit_after_lookup :
  assert property (@(posedge clk) disable iff (in_reset) wc_hit |-> $past(lookup, `DFC_WC_LAT))
  else begin
    fail();
    $error("wcam: hit without a lookup %0d cycles earlier", `DFC_WC_LAT);
  end

  a_index_in_range :
  assert property (@(posedge clk) disable iff (in_reset) wc_hit |-> (wc_index[RULE_W+:SEG_W] < SEGMENTS))
  else begin
    fail();
    $error("wcam: hit index %0d outside the physical rules", wc_index);
  end

  a_index_zero_on_miss :
  assert property (@(posedge clk) disable iff (in_reset) !wc_hit |-> (wc_index == '0))
  else begin
    fail();
    $error("wcam: index %0d without a hit", wc_index);
  end

  a_position_lowest :
  assert property (@(posedge clk) disable iff (in_reset) {wc_hit, wc_index[INDEX_W-1:0]} == $past(
      (lookup_s5 && !rst) ? lowest_rule(seg_hit_rx, seg_rule_rx, map_s5) : '0
  ))
  else begin
    fail();
    $error("wcam: hit %0b index %0d is not the lowest hitting position's rule", wc_hit, wc_index);
  end

  // Segment results cross to the encoder through the receiving registers
  a_segment_received :
  assert property (@(posedge clk) 1'b1 |=> (seg_hit_rx == $past(
      seg_hit
  )) && (seg_rule_rx == $past(
      seg_rule
  )))
  else begin
    fail();
    $error("wcam: receiving registers do not hold the segment results of the cycle before");
  end

  // A header uses the map that the registers hold in its cycle 3, which has
  // every change of the update slots ahead of it and none behind it
  logic                       header_epoch;
  logic [POSITIONS*SEG_W-1:0] header_map;

  always_ff @(posedge clk) begin
    header_epoch <= epoch;
  end

  assign header_map = header_epoch ? map1[POSITIONS*SEG_W-1:0] : map0[POSITIONS*SEG_W-1:0];

  a_header_map :
  assert property (@(posedge clk) disable iff (in_reset) lookup_s5 |-> map_s5 == $past(
      header_map, 2
  ))
  else begin
    fail();
    $error("wcam: header map %h is not the map of its cycle 3", map_s5);
  end

  a_query_quiet :
  assert property (@(posedge clk) disable iff (in_reset) !$past(vq_addressed) |-> (vq_vis == '0))
  else begin
    fail();
    $error("wcam: visibility query answered although not addressed");
  end

  c_hit :
  cover property (@(posedge clk) disable iff (in_reset) wc_hit);

  c_swap :
  cover property (@(posedge clk) disable iff (in_reset) upd_ready && (upd_op == `DFC_UOP_WC_SEGSWAP));

  c_copy_beside_row :
  cover property (@(posedge clk) disable iff (in_reset) view_copy && (row_write != '0));

endmodule

bind dfc_wcam dfc_wcam_checker #(
    .STAGE   (STAGE),
    .WC_RULES(WC_RULES)
) u_dfc_wcam_checker (
    .clk          (clk),
    .rst_port     (rst),
    .rst          (rst_unit),
    .rst_group    (rst_group),
    .lookup       (lookup),
    .upd          (upd),
    .upd_early    (upd_early),
    .epoch        (epoch),
    .key          (key),
    .wc_hit       (wc_hit),
    .wc_index     (wc_index),
    .upd_valid    (upd_valid),
    .upd_target   (upd_target),
    .upd_stage    (upd_stage),
    .upd_op       (upd_op),
    .upd_addr     (upd_addr),
    .upd_vis_we   (upd_vis_we),
    .upd_mask     (upd_mask),
    .upd_ready    (upd_ready),
    .upd_rsp_valid(upd_rsp_valid),
    .upd_rsp_data (upd_rsp_data),
    .vq_target    (vq_target),
    .vq_stage     (vq_stage),
    .vq_addr      (vq_addr),
    .vq_vis       (vq_vis),
    .view_copy    (view_copy),
    .map0         (map0_reg),
    .map1         (map1_reg),
    .lookup_s5    (lookup_s5_reg),
    .map_s5       (map_s5_reg),
    .seg_hit      (seg_hit),
    .seg_rule     (seg_rule),
    .seg_hit_rx   (seg_hit_rx_reg),
    .seg_rule_rx  (seg_rule_rx_reg),
    .row_write    (write_reg),
    .apply_vis_we (apply_vis_we_reg),
    .apply_swap   (swap_reg)
);

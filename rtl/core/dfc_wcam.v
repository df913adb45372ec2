// Wildcard stride-bitmap memory

`include "dfc_defs.vh"

module dfc_wcam #(
    parameter STAGE    = 0,
    parameter WC_RULES = 1024,
    // Fewer rows than the nibble values serve reduced layout runs only
    parameter WC_ROWS  = `DFC_WC_ROWS
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           lookup,
    // Read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                           upd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                           upd_early,
    input  wire                           epoch,
    input  wire [      `DFC_WC_KEY_W-1:0] key,
    output wire                           wc_hit,
    output wire [                   10:0] wc_index,
    input  wire                           upd_valid,
    input  wire [         `DFC_TGT_W-1:0] upd_target,
    input  wire [                    1:0] upd_stage,
    input  wire [      `DFC_UPD_OP_W-1:0] upd_op,
    // Address bits above the swap positions carry nothing for wcam ops
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `DFC_UPD_ADDR_W-1:0] upd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                    1:0] upd_vis_we,
    input  wire [                    1:0] upd_vis_val,
    input  wire [    `DFC_UPD_MASK_W-1:0] upd_mask,
    input  wire [    `DFC_UPD_DATA_W-1:0] upd_data,
    output wire                           upd_ready,
    output wire                           upd_rsp_valid,
    output wire [     `DFC_UPD_RSP_W-1:0] upd_rsp_data,
    input  wire [         `DFC_TGT_W-1:0] vq_target,
    input  wire [                    1:0] vq_stage,
    input  wire [    `DFC_UPD_ADDR_W-1:0] vq_addr,
    output wire [2*`DFC_WC_SEG_RULES-1:0] vq_vis,
    input  wire                           view_copy,
    input  wire                           view_copy_epoch
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_MULTIPLE_IN(WC_RULES, `DFC_WC_SEG_RULES, 1024)) begin : g_bad_wc_rules
      dfc_bad_size_WC_RULES_not_multiple_of_64_from_64_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(WC_ROWS, 2, `DFC_WC_ROWS)) begin : g_bad_wc_rows
      dfc_bad_size_WC_ROWS_not_power_of_two_from_2_to_16 u_bad ();
    end
  endgenerate

  // Sizes
  localparam SEG_RULES = `DFC_WC_SEG_RULES;
  localparam RULE_W = $clog2(`DFC_WC_SEG_RULES);
  localparam TILE_ROW_W = $clog2(WC_ROWS);
  localparam POSITIONS = WC_RULES / SEG_RULES;
  localparam SEGMENTS = POSITIONS + `DFC_WC_SPARE_SEGS;
  localparam RULES = SEGMENTS * SEG_RULES;
  localparam SEG_W = `DFC_UPD_WC_SEGMENT_W;
  localparam INDEX_W = SEG_W + RULE_W;
  localparam SEG_SPACE = 1 << SEG_W;
  localparam PAD_SEGS = SEG_SPACE - SEGMENTS;
  localparam POS_W = (POSITIONS > 1) ? $clog2(POSITIONS) : 1;
  localparam [1:0] STAGE_ID = STAGE[1:0];
  localparam [SEG_W-1:0] SEG_LIMIT = SEGMENTS[SEG_W-1:0];
  localparam [`DFC_UPD_ADDR_W-1:0] VQ_LIMIT = SEGMENTS[`DFC_UPD_ADDR_W-1:0];
  localparam GROUP_SEGS = 6;
  localparam GROUPS = (SEGMENTS + GROUP_SEGS - 1) / GROUP_SEGS;

  // Reset copies, the unit's own and one per group of segments
  wire              rst_unit;
  wire [GROUPS-1:0] rst_group;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_rst_group
      dfc_reset_copy #(
          .DEPTH(1)
      ) u_rst_group (
          .clk    (clk),
          .rst_in (rst_unit),
          .rst_out(rst_group[group])
      );
    end
  endgenerate

  // Update decode, one cycle ahead of the update slot
  wire                  upd_accept;
  wire                  row_write;
  wire                  vis_write;
  wire                  seg_swap;
  wire [     SEG_W-1:0] upd_segment;
  wire [TILE_ROW_W-1:0] upd_row;
  wire [     SEG_W-1:0] pos_a;
  wire [     SEG_W-1:0] pos_b;

  assign upd_accept = upd_valid && upd_early && (upd_target == `DFC_TGT_WCAM) &&
      (upd_stage == STAGE_ID);
  assign row_write = upd_accept && (upd_op == `DFC_UOP_WC_ROW);
  assign vis_write = upd_accept && ((upd_op == `DFC_UOP_WC_ROW) || (upd_op == `DFC_UOP_WC_VIS));
  assign seg_swap = upd_accept && (upd_op == `DFC_UOP_WC_SEGSWAP) &&
      (pos_a < SEG_LIMIT) && (pos_b < SEG_LIMIT);
  assign upd_segment = upd_addr[`DFC_UPD_WC_SEGMENT+:SEG_W];
  assign upd_row = upd_addr[`DFC_UPD_WC_ROW+:TILE_ROW_W];
  assign pos_a = upd_addr[`DFC_UPD_WC_POSITION_A+:SEG_W];
  assign pos_b = upd_addr[`DFC_UPD_WC_POSITION_B+:SEG_W];

  assign upd_ready = upd_accept;
  assign upd_rsp_valid = 1'b0;
  assign upd_rsp_data = {`DFC_UPD_RSP_W{1'b0}};

  // Update applied in the slot
  reg     [         SEGMENTS-1:0] write_reg;
  reg     [         SEGMENTS-1:0] vis_sel_reg;
  reg     [         SEGMENTS-1:0] write_next;
  reg     [         SEGMENTS-1:0] vis_sel_next;
  reg     [GROUPS*GROUP_SEGS-1:0] touched;
  reg     [           GROUPS-1:0] group_load;
  reg     [                  1:0] apply_vis_we_reg;
  reg     [                  1:0] apply_vis_val_reg;
  reg                             swap_reg;
  reg     [            SEG_W-1:0] pos_a_reg;
  reg     [            SEG_W-1:0] pos_b_reg;

  // Row write copies, one beside each group of segments
  reg     [       TILE_ROW_W-1:0] group_row_reg     [0:GROUPS-1];
  reg     [  `DFC_UPD_DATA_W-1:0] group_data_reg    [0:GROUPS-1];
  reg     [  `DFC_UPD_MASK_W-1:0] group_mask_reg    [0:GROUPS-1];

  integer                         g;
  integer                         m;
  integer                         v;

  // Pick the segments and groups that the op touches
  always @* begin
    write_next   = {SEGMENTS{1'b0}};
    vis_sel_next = {SEGMENTS{1'b0}};
    touched      = {(GROUPS * GROUP_SEGS) {1'b0}};
    for (m = 0; m < SEGMENTS; m = m + 1) begin
      if (upd_segment == m[SEG_W-1:0]) begin
        write_next[m]   = row_write;
        vis_sel_next[m] = vis_write;
        touched[m]      = vis_write;
      end
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_load[g] = |touched[g*GROUP_SEGS+:GROUP_SEGS];
    end
  end

  always @(posedge clk) begin
    if (rst_unit) begin
      write_reg        <= {SEGMENTS{1'b0}};
      vis_sel_reg      <= {SEGMENTS{1'b0}};
      apply_vis_we_reg <= 2'b00;
      swap_reg         <= 1'b0;
    end else begin
      write_reg        <= write_next;
      vis_sel_reg      <= vis_sel_next;
      apply_vis_we_reg <= (vis_write || seg_swap) ? upd_vis_we : 2'b00;
      swap_reg         <= seg_swap;
    end
  end

  always @(posedge clk) begin
    apply_vis_val_reg <= upd_vis_val;
    pos_a_reg         <= pos_a;
    pos_b_reg         <= pos_b;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (group_load[g]) begin
        group_row_reg[g]  <= upd_row;
        group_data_reg[g] <= upd_data;
        group_mask_reg[g] <= upd_mask;
      end
    end
  end

  // Lookup pipeline
  reg                         lookup_s3_reg;
  reg                         epoch_s3_reg;
  reg                         lookup_s4_reg;
  reg  [ POSITIONS*SEG_W-1:0] map_s4_reg;
  reg                         lookup_s5_reg;
  reg  [ POSITIONS*SEG_W-1:0] map_s5_reg;
  reg                         wc_hit_reg;
  reg  [         INDEX_W-1:0] wc_index_reg;

  // Visibility and segment maps
  reg  [           RULES-1:0] vis0_reg;
  reg  [           RULES-1:0] vis1_reg;
  reg  [           RULES-1:0] vis0_next;
  reg  [           RULES-1:0] vis1_next;
  reg  [           RULES-1:0] vis_view_reg;
  reg  [  SEGMENTS*SEG_W-1:0] map0_reg;
  reg  [  SEGMENTS*SEG_W-1:0] map1_reg;
  reg  [  SEGMENTS*SEG_W-1:0] map0_next;
  reg  [  SEGMENTS*SEG_W-1:0] map1_next;
  wire [  SEGMENTS*SEG_W-1:0] map_identity;
  wire [           RULES-1:0] vis_mask;
  reg  [           SEG_W-1:0] entry_a;
  reg  [           SEG_W-1:0] entry_b;
  reg  [ SEG_SPACE*SEG_W-1:0] map_read;

  // Segment columns and the registers that receive their results
  wire [        SEGMENTS-1:0] seg_hit;
  wire [ SEGMENTS*RULE_W-1:0] seg_rule;
  reg  [        SEGMENTS-1:0] seg_hit_rx_reg;
  reg  [ SEGMENTS*RULE_W-1:0] seg_rule_rx_reg;
  wire [       SEG_SPACE-1:0] seg_hit_any;
  wire [SEG_SPACE*RULE_W-1:0] seg_rule_any;

  // Pad to every 5-bit segment number so that no read runs off the end
  assign seg_hit_any  = {{PAD_SEGS{1'b0}}, seg_hit_rx_reg};
  assign seg_rule_any = {{(PAD_SEGS * RULE_W) {1'b0}}, seg_rule_rx_reg};

  genvar segment;
  generate
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin : g_segment
      dfc_wcam_segment #(
          .ROWS(WC_ROWS)
      ) u_segment (
          .clk      (clk),
          .lookup   (lookup),
          .key      (key),
          .row_write(write_reg[segment]),
          .row      (group_row_reg[segment/GROUP_SEGS]),
          .row_data (group_data_reg[segment/GROUP_SEGS]),
          .rule_mask(group_mask_reg[segment/GROUP_SEGS]),
          .visible  (vis_view_reg[segment*SEG_RULES+:SEG_RULES]),
          .seg_hit  (seg_hit[segment]),
          .seg_rule (seg_rule[segment*RULE_W+:RULE_W])
      );

      // Reset the maps to the identity
      localparam [SEG_W-1:0] SEGMENT_ID = segment;
      assign map_identity[segment*SEG_W+:SEG_W] = SEGMENT_ID;

      // Expand the rule mask over the addressed segment
      assign vis_mask[segment*SEG_RULES+:SEG_RULES] =
          {SEG_RULES{vis_sel_reg[segment]}} & group_mask_reg[segment/GROUP_SEGS];
    end
  endgenerate

  // Receive the segment results
  always @(posedge clk) begin
    seg_hit_rx_reg  <= seg_hit;
    seg_rule_rx_reg <= seg_rule;
  end

  // Select each position's segment result
  reg     [      (1<<POS_W)-1:0] pos_hit;
  reg     [POSITIONS*RULE_W-1:0] pos_rule;
  wire                           pos_found;
  wire    [           POS_W-1:0] pos_win;
  wire    [           SEG_W-1:0] win_segment;
  wire    [          RULE_W-1:0] win_rule;

  integer                        p;
  always @* begin
    pos_hit  = {(1 << POS_W) {1'b0}};
    pos_rule = {(POSITIONS * RULE_W) {1'b0}};
    for (p = 0; p < POSITIONS; p = p + 1) begin
      pos_hit[p] = seg_hit_any[map_s5_reg[p*SEG_W+:SEG_W]];
      pos_rule[p*RULE_W+:RULE_W] = seg_rule_any[map_s5_reg[p*SEG_W+:SEG_W]*RULE_W+:RULE_W];
    end
  end

  dfc_wcam_lowest #(
      .INDEX_W(POS_W)
  ) u_position (
      .bits (pos_hit),
      .found(pos_found),
      .index(pos_win)
  );

  assign win_segment = map_s5_reg[pos_win*SEG_W+:SEG_W];
  assign win_rule = pos_rule[pos_win*RULE_W+:RULE_W];

  always @(posedge clk) begin
    if (rst_unit) begin
      lookup_s3_reg <= 1'b0;
      lookup_s4_reg <= 1'b0;
      lookup_s5_reg <= 1'b0;
      wc_hit_reg    <= 1'b0;
      wc_index_reg  <= {INDEX_W{1'b0}};
    end else begin
      lookup_s3_reg <= lookup;
      lookup_s4_reg <= lookup_s3_reg;
      lookup_s5_reg <= lookup_s4_reg;
      wc_hit_reg    <= lookup_s5_reg && pos_found;
      wc_index_reg  <= (lookup_s5_reg && pos_found) ? {win_segment, win_rule} : {INDEX_W{1'b0}};
    end
  end

  // Read the header's map in cycle 3 and carry it to the select. A swap in
  // the update slot right behind the header lands at the end of cycle 3, so
  // a later read would give the header the new map.
  always @(posedge clk) begin
    epoch_s3_reg <= epoch;
    map_s4_reg   <= epoch_s3_reg ? map1_reg[POSITIONS*SEG_W-1:0] : map0_reg[POSITIONS*SEG_W-1:0];
    map_s5_reg   <= map_s4_reg;
  end

  assign wc_hit   = wc_hit_reg;
  assign wc_index = wc_index_reg;

  // View copy first, then the update on top of it
  always @* begin
    vis0_next = vis0_reg;
    vis1_next = vis1_reg;
    map0_next = map0_reg;
    map1_next = map1_reg;

    if (view_copy) begin
      if (view_copy_epoch) begin
        vis0_next = vis1_reg;
        map0_next = map1_reg;
      end else begin
        vis1_next = vis0_reg;
        map1_next = map0_reg;
      end
    end

    if (apply_vis_we_reg[0]) begin
      vis0_next = (vis0_next & ~vis_mask) | ({RULES{apply_vis_val_reg[0]}} & vis_mask);
    end
    if (apply_vis_we_reg[1]) begin
      vis1_next = (vis1_next & ~vis_mask) | ({RULES{apply_vis_val_reg[1]}} & vis_mask);
    end

    map_read = {{(PAD_SEGS * SEG_W) {1'b0}}, map0_next};
    entry_a  = map_read[pos_a_reg*SEG_W+:SEG_W];
    entry_b  = map_read[pos_b_reg*SEG_W+:SEG_W];
    if (swap_reg && apply_vis_we_reg[0]) begin
      map0_next[pos_a_reg*SEG_W+:SEG_W] = entry_b;
      map0_next[pos_b_reg*SEG_W+:SEG_W] = entry_a;
    end

    map_read = {{(PAD_SEGS * SEG_W) {1'b0}}, map1_next};
    entry_a  = map_read[pos_a_reg*SEG_W+:SEG_W];
    entry_b  = map_read[pos_b_reg*SEG_W+:SEG_W];
    if (swap_reg && apply_vis_we_reg[1]) begin
      map1_next[pos_a_reg*SEG_W+:SEG_W] = entry_b;
      map1_next[pos_b_reg*SEG_W+:SEG_W] = entry_a;
    end
  end

  // Each group of segments clears its visibility on its own reset copy
  always @(posedge clk) begin
    for (v = 0; v < SEGMENTS; v = v + 1) begin
      if (rst_group[v/GROUP_SEGS]) begin
        vis0_reg[v*SEG_RULES+:SEG_RULES] <= {SEG_RULES{1'b0}};
        vis1_reg[v*SEG_RULES+:SEG_RULES] <= {SEG_RULES{1'b0}};
      end else begin
        vis0_reg[v*SEG_RULES+:SEG_RULES] <= vis0_next[v*SEG_RULES+:SEG_RULES];
        vis1_reg[v*SEG_RULES+:SEG_RULES] <= vis1_next[v*SEG_RULES+:SEG_RULES];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_unit) begin
      map0_reg <= map_identity;
      map1_reg <= map_identity;
    end else begin
      map0_reg <= map0_next;
      map1_reg <= map1_next;
    end
  end

  // Register the view of the header's epoch beside the segments. It is taken
  // from the next state, so a header sees exactly the bits that the
  // registers hold in its cycle 3.
  always @(posedge clk) begin
    vis_view_reg <= epoch ? vis1_next : vis0_next;
  end

  // Visibility query
  reg                               vq_addressed;
  reg     [        2*SEG_RULES-1:0] vq_pairs;
  reg     [        2*SEG_RULES-1:0] vq_vis_reg;
  wire    [SEG_SPACE*SEG_RULES-1:0] vq_vis0;
  wire    [SEG_SPACE*SEG_RULES-1:0] vq_vis1;
  integer                           r;

  assign vq_vis0 = {{(PAD_SEGS * SEG_RULES) {1'b0}}, vis0_reg};
  assign vq_vis1 = {{(PAD_SEGS * SEG_RULES) {1'b0}}, vis1_reg};

  always @* begin
    vq_addressed = (vq_target == `DFC_TGT_WCAM) && (vq_stage == STAGE_ID) && (vq_addr < VQ_LIMIT);
    vq_pairs = {(2 * SEG_RULES) {1'b0}};
    for (r = 0; r < SEG_RULES; r = r + 1) begin
      vq_pairs[2*r]   = vq_vis0[vq_addr[`DFC_UPD_VQ_SEGMENT+:SEG_W]*SEG_RULES+r];
      vq_pairs[2*r+1] = vq_vis1[vq_addr[`DFC_UPD_VQ_SEGMENT+:SEG_W]*SEG_RULES+r];
    end
  end

  always @(posedge clk) begin
    if (rst_unit) begin
      vq_vis_reg <= {(2 * SEG_RULES) {1'b0}};
    end else begin
      vq_vis_reg <= vq_addressed ? vq_pairs : {(2 * SEG_RULES) {1'b0}};
    end
  end

  assign vq_vis = vq_vis_reg;

endmodule

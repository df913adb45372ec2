// Wildcard segment column

`include "dfc_defs.vh"

module dfc_wcam_segment #(
    // Fewer rows than the nibble values serve reduced layout runs only
    parameter ROWS = `DFC_WC_ROWS
) (
    input  wire                                         clk,
    input  wire                                         lookup,
    input  wire [                    `DFC_WC_KEY_W-1:0] key,
    input  wire                                         row_write,
    input  wire [                     $clog2(ROWS)-1:0] row,
    input  wire [`DFC_WC_STRIDES*`DFC_WC_SEG_RULES-1:0] row_data,
    input  wire [                `DFC_WC_SEG_RULES-1:0] rule_mask,
    input  wire [                `DFC_WC_SEG_RULES-1:0] visible,
    output wire                                         seg_hit,
    output wire [        $clog2(`DFC_WC_SEG_RULES)-1:0] seg_rule
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_POWER_OF_TWO_IN(ROWS, 2, `DFC_WC_ROWS)) begin : g_bad_rows
      dfc_bad_size_ROWS_not_power_of_two_from_2_to_16 u_bad ();
    end
  endgenerate

  localparam RULES = `DFC_WC_SEG_RULES;
  localparam RULE_W = $clog2(`DFC_WC_SEG_RULES);
  localparam NIBBLE_W = `DFC_WC_KEY_W / `DFC_WC_STRIDES;
  localparam ROW_W = $clog2(ROWS);

  wire [`DFC_WC_STRIDES*RULES-1:0] tile_rows;
  reg  [                RULES-1:0] match;
  wire                             match_found;
  wire [               RULE_W-1:0] match_rule;
  reg                              seg_hit_reg;
  reg  [               RULE_W-1:0] seg_rule_reg;

  // Stride tiles
  genvar stride;
  generate
    for (stride = 0; stride < `DFC_WC_STRIDES; stride = stride + 1) begin : g_stride
      dfc_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(RULES)
      ) u_tile (
          .clk  (clk),
          .en   (lookup | row_write),
          .we   (row_write),
          .addr (row_write ? row : key[stride*NIBBLE_W+:ROW_W]),
          .wdata(row_data[stride*RULES+:RULES]),
          .wmask(rule_mask),
          .rdata(tile_rows[stride*RULES+:RULES])
      );

      // Leave the nibble bits above the row index unread below 16 rows
      if (ROW_W < NIBBLE_W) begin : g_short_rows
        wire unused_key_bits = &{1'b0, key[stride*NIBBLE_W+ROW_W+:NIBBLE_W-ROW_W]};
      end
    end
  endgenerate

  // AND the stride rows under visibility
  integer k;
  always @* begin
    match = visible;
    for (k = 0; k < `DFC_WC_STRIDES; k = k + 1) begin
      match = match & tile_rows[k*RULES+:RULES];
    end
  end

  dfc_wcam_lowest #(
      .INDEX_W(RULE_W)
  ) u_lowest (
      .bits (match),
      .found(match_found),
      .index(match_rule)
  );

  // Register the segment result
  always @(posedge clk) begin
    seg_hit_reg  <= match_found;
    seg_rule_reg <= match_rule;
  end

  assign seg_hit  = seg_hit_reg;
  assign seg_rule = seg_rule_reg;

endmodule

// Wildcard burst row buffer

`include "dfc_defs.vh"

module dfc_update_burst_buf (
    input  wire                         clk,
    input  wire                         store_value_en,
    input  wire                         store_action_en,
    input  wire                         store_bank,
    input  wire [                  5:0] store_pos,
    input  wire [  2*`DFC_WC_KEY_W-1:0] store_data,
    input  wire                         read_bank,
    input  wire [                  3:0] read_row,
    input  wire [                  3:0] read_group,
    input  wire [`DFC_WC_SEG_RULES-1:0] read_rules,
    output reg  [  `DFC_UPD_DATA_W-1:0] row_bits,
    output reg  [     4*`DFC_ACT_W-1:0] group_actions
);

  localparam SEG_RULES = `DFC_WC_SEG_RULES;
  localparam KEY_W = `DFC_WC_KEY_W;
  localparam STRIDES = `DFC_WC_STRIDES;
  localparam ENTRIES = 2 * SEG_RULES;

  // Rule value, mask and action per bank and rule position
  reg [     KEY_W-1:0] value_mem [0:ENTRIES-1];
  reg [     KEY_W-1:0] mask_mem  [0:ENTRIES-1];
  reg [`DFC_ACT_W-1:0] action_mem[0:ENTRIES-1];

  always @(posedge clk) begin
    if (store_value_en) begin
      value_mem[{store_bank, store_pos}] <= store_data[0+:KEY_W];
      mask_mem[{store_bank, store_pos}]  <= store_data[KEY_W+:KEY_W];
    end
    if (store_action_en) begin
      action_mem[{store_bank, store_pos}] <= store_data[0+:`DFC_ACT_W];
    end
  end

  // Build one row of every stride
  integer rule;
  integer stride;
  reg [KEY_W-1:0] value;
  reg [KEY_W-1:0] mask;
  always @* begin
    row_bits = {`DFC_UPD_DATA_W{1'b0}};
    for (rule = 0; rule < SEG_RULES; rule = rule + 1) begin
      value = value_mem[{read_bank, rule[5:0]}];
      mask  = mask_mem[{read_bank, rule[5:0]}];
      for (stride = 0; stride < STRIDES; stride = stride + 1) begin
        row_bits[SEG_RULES*stride+rule] = read_rules[rule] &&
            (((read_row ^ value[4*stride+:4]) & mask[4*stride+:4]) == 4'd0);
      end
    end
  end

  // Read the four actions of one group
  integer lane;
  always @* begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      group_actions[`DFC_ACT_W*lane+:`DFC_ACT_W] = action_mem[{read_bank, read_group, lane[1:0]}];
    end
  end

endmodule

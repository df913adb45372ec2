// Wildcard burst row buffer

`include "dfc_defs.vh"

module dfc_update_burst_buf (
    input  wire                         clk,
    input  wire                         store_value_en,
    input  wire                         store_action_en,
    input  wire                         store_bank,
    input  wire [                  5:0] store_pos,
    // Only the value, mask and action fields of a rule beat are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `DFC_CMD_W-1:0] store_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         read_bank,
    input  wire [`DFC_UPD_WC_ROW_W-1:0] read_row,
    input  wire [`DFC_UPD_WC_ROW_W-1:0] read_group,
    input  wire [`DFC_WC_SEG_RULES-1:0] read_rules,
    output reg  [  `DFC_UPD_DATA_W-1:0] row_bits,
    output reg  [     4*`DFC_ACT_W-1:0] group_actions
);

  localparam SEG_RULES = `DFC_WC_SEG_RULES;
  localparam KEY_W = `DFC_WC_KEY_W;
  localparam ACT_W = `DFC_ACT_W;
  localparam STRIDES = `DFC_WC_STRIDES;
  localparam ROW_W = `DFC_UPD_WC_ROW_W;
  localparam ROW_RULES = 1 << `DFC_UPD_ACT_SLOT_W;
  localparam ENTRIES = 2 * SEG_RULES;

  // Every rule of a bank is read at once to build a row, so the buffer is kept in flops
  reg [ENTRIES*KEY_W-1:0] value_bits;
  reg [ENTRIES*KEY_W-1:0] mask_bits;
  reg [ENTRIES*ACT_W-1:0] action_bits;

  wire [6:0] store_entry;

  assign store_entry = {store_bank, store_pos};

  // Store a rule or its action
  always @(posedge clk) begin
    if (store_value_en) begin
      value_bits[store_entry*KEY_W+:KEY_W] <= store_data[`DFC_CMD_WC_VALUE+:`DFC_CMD_WC_VALUE_W];
      mask_bits[store_entry*KEY_W+:KEY_W]  <= store_data[`DFC_CMD_WC_MASK+:`DFC_CMD_WC_MASK_W];
    end
    if (store_action_en) begin
      action_bits[store_entry*ACT_W+:ACT_W] <= store_data[`DFC_CMD_WC_ACTION+:`DFC_CMD_WC_ACTION_W];
    end
  end

  // Build one row of every stride
  integer             rule;
  integer             stride;
  reg     [KEY_W-1:0] value;
  reg     [KEY_W-1:0] mask;
  always @* begin
    row_bits = {`DFC_UPD_DATA_W{1'b0}};
    for (rule = 0; rule < SEG_RULES; rule = rule + 1) begin
      value = read_bank ? value_bits[(SEG_RULES+rule)*KEY_W+:KEY_W] : value_bits[rule*KEY_W+:KEY_W];
      mask = read_bank ? mask_bits[(SEG_RULES+rule)*KEY_W+:KEY_W] : mask_bits[rule*KEY_W+:KEY_W];
      for (stride = 0; stride < STRIDES; stride = stride + 1) begin
        row_bits[SEG_RULES*stride+rule] = read_rules[rule] &&
            (((read_row ^ value[ROW_W*stride+:ROW_W]) & mask[ROW_W*stride+:ROW_W]) == {ROW_W{1'b0}});
      end
    end
  end

  // Read the four actions of one group
  wire [ROW_W:0] group_entry;

  assign group_entry = {read_bank, read_group};

  always @* begin
    group_actions = action_bits[group_entry*ROW_RULES*ACT_W+:ROW_RULES*ACT_W];
  end

endmodule

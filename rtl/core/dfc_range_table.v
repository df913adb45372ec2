// Port range comparators

`include "dfc_defs.vh"

module dfc_range_table #(
    parameter WIDTH   = 16,
    parameter CLASS_W = 5,
    parameter ENTRIES = `DFC_RNG_ENTRIES
) (
    input wire clk,
    input wire rst,

    input  wire [  WIDTH-1:0] field,
    input  wire               epoch,
    output wire [CLASS_W-1:0] class_code,

    input  wire                            write_en,
    input  wire                            vis_en,
    input  wire [`DFC_UPD_RNG_ENTRY_W-1:0] write_entry,
    input  wire [               WIDTH-1:0] write_low,
    input  wire [               WIDTH-1:0] write_high,
    input  wire [             CLASS_W-1:0] write_class,
    input  wire [                     1:0] vis_we,
    input  wire [                     1:0] vis_val,
    input  wire                            view_copy,
    input  wire                            view_copy_epoch,
    output wire [           2*ENTRIES-1:0] vis
);

  localparam ENTRY_W = `DFC_UPD_RNG_ENTRY_W;
  localparam INDEX_W = $clog2(ENTRIES);

  // Entries
  reg     [    WIDTH-1:0] low_reg         [0:ENTRIES-1];
  reg     [    WIDTH-1:0] high_reg        [0:ENTRIES-1];
  reg     [  CLASS_W-1:0] class_reg       [0:ENTRIES-1];
  reg     [2*ENTRIES-1:0] vis_reg;
  reg     [2*ENTRIES-1:0] vis_next;

  // Lookup pipeline
  reg     [    WIDTH-1:0] field_reg;
  reg                     epoch_reg;
  reg     [  ENTRIES-1:0] match_next;
  reg     [  ENTRIES-1:0] match_reg;
  wire    [  ENTRIES-1:0] lowest_match;
  reg     [  CLASS_W-1:0] class_code_next;
  reg     [  CLASS_W-1:0] class_code_reg;

  wire                    entry_exists;
  wire    [  INDEX_W-1:0] entry_index;
  integer                 e;
  integer                 p;

  assign class_code = class_code_reg;
  assign vis = vis_reg;

  // Drop writes past the last entry of a reduced table
  if (ENTRIES < (1 << ENTRY_W)) begin : g_reduced
    assign entry_exists = (write_entry < ENTRIES[ENTRY_W-1:0]);
    assign entry_index  = write_entry[INDEX_W-1:0];
  end else begin : g_full
    assign entry_exists = 1'b1;
    assign entry_index  = write_entry;
  end

  // Store entry contents
  always @(posedge clk) begin
    if (write_en && entry_exists) begin
      low_reg[entry_index]   <= write_low;
      high_reg[entry_index]  <= write_high;
      class_reg[entry_index] <= write_class;
    end
  end

  // Update visibility, write over copy
  always @* begin
    vis_next = vis_reg;
    if (view_copy) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        vis_next[2*e+!view_copy_epoch] = vis_reg[2*e+view_copy_epoch];
      end
    end
    if (vis_en && entry_exists) begin
      for (p = 0; p < 2; p = p + 1) begin
        if (vis_we[p]) begin
          vis_next[2*entry_index+p] = vis_val[p];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vis_reg <= {2 * ENTRIES{1'b0}};
    end else begin
      vis_reg <= vis_next;
    end
  end

  // Register the field
  always @(posedge clk) begin
    field_reg <= field;
    epoch_reg <= epoch;
  end

  // Compare bounds
  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      match_next[e] = vis_reg[2*e+epoch_reg] && (field_reg >= low_reg[e]) &&
          (field_reg <= high_reg[e]);
    end
  end

  always @(posedge clk) begin
    match_reg <= match_next;
  end

  // Take the lowest matching entry
  assign lowest_match = match_reg & ~(match_reg -{{(ENTRIES - 1) {1'b0}}, 1'b1});

  always @* begin
    class_code_next = {CLASS_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      class_code_next = class_code_next | ({CLASS_W{lowest_match[e]}} & class_reg[e]);
    end
  end

  always @(posedge clk) begin
    class_code_reg <= class_code_next;
  end

endmodule

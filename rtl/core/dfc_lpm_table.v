// Longest-prefix table

`include "dfc_defs.vh"

module dfc_lpm_table #(
    parameter WIDTH   = 32,
    parameter CLASS_W = 8,
    parameter ENTRIES = `DFC_LPM_ENTRIES
) (
    input wire clk,
    input wire rst,

    input  wire [  WIDTH-1:0] field,
    input  wire               field_valid,
    input  wire               epoch,
    output wire [CLASS_W-1:0] class_code,

    input  wire                            write_en,
    input  wire                            vis_en,
    input  wire [`DFC_UPD_LPM_ENTRY_W-1:0] write_entry,
    input  wire [               WIDTH-1:0] write_value,
    input  wire [                     7:0] write_length,
    input  wire [             CLASS_W-1:0] write_class,
    input  wire [                     1:0] vis_we,
    input  wire [                     1:0] vis_val,
    input  wire                            view_copy,
    input  wire                            view_copy_epoch,
    output wire [           2*ENTRIES-1:0] vis
);

  localparam ENTRY_W = `DFC_UPD_LPM_ENTRY_W;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam LENGTH_W = $clog2(WIDTH + 1);
  localparam GROUP_SIZE = 4;
  localparam GROUPS = ENTRIES / GROUP_SIZE;
  localparam NODES = 2 * GROUPS - 1;
  localparam [7:0] MAX_LENGTH = WIDTH[7:0];

  // Entries
  reg     [    WIDTH-1:0] value_reg       [0:ENTRIES-1];
  reg     [ LENGTH_W-1:0] length_reg      [0:ENTRIES-1];
  reg     [  CLASS_W-1:0] class_reg       [0:ENTRIES-1];
  reg     [2*ENTRIES-1:0] vis_reg;
  reg     [2*ENTRIES-1:0] vis_next;

  // Lookup pipeline
  reg     [    WIDTH-1:0] field_reg;
  reg                     field_valid_reg;
  reg                     epoch_reg;
  reg     [  ENTRIES-1:0] match_next;
  reg     [   GROUPS-1:0] group_hit_reg;
  reg     [ LENGTH_W-1:0] group_length_reg[ 0:GROUPS-1];
  reg     [  CLASS_W-1:0] group_class_reg [ 0:GROUPS-1];
  reg     [  CLASS_W-1:0] class_code_next;
  reg     [  CLASS_W-1:0] class_code_reg;

  // Selection tree over the group winners, leaves at GROUPS-1 and up
  reg                     node_hit        [  0:NODES-1];
  reg     [ LENGTH_W-1:0] node_length     [  0:NODES-1];
  reg     [  CLASS_W-1:0] node_class      [  0:NODES-1];

  wire                    entry_exists;
  wire    [  INDEX_W-1:0] entry_index;
  wire    [ LENGTH_W-1:0] length_clamped;
  reg     [    WIDTH-1:0] prefix_mask;
  integer                 e;
  integer                 n;
  integer                 p;
  genvar grp;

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
  assign length_clamped = (write_length > MAX_LENGTH) ? MAX_LENGTH[LENGTH_W-1:0] :
      write_length[LENGTH_W-1:0];

  always @(posedge clk) begin
    if (write_en && entry_exists) begin
      value_reg[entry_index]  <= write_value;
      length_reg[entry_index] <= length_clamped;
      class_reg[entry_index]  <= write_class;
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
    field_reg       <= field;
    field_valid_reg <= field_valid;
    epoch_reg       <= epoch;
  end

  // Compare prefixes
  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      prefix_mask = ~({WIDTH{1'b1}} >> length_reg[e]);
      match_next[e] = field_valid_reg && vis_reg[2*e+epoch_reg] &&
          (((field_reg ^ value_reg[e]) & prefix_mask) == {WIDTH{1'b0}});
    end
  end

  // Pick the longest match of each group of four, lower entry on a tie. Length
  // and class are taken a cycle before the final pick, which is safe because
  // contents are written only into entries invisible in both epochs.
  generate
    for (grp = 0; grp < GROUPS; grp = grp + 1) begin : g_group
      localparam BASE = GROUP_SIZE * grp;

      wire       low_second_longer;
      wire       high_second_longer;
      wire [3:0] high_longer;
      wire       low_hit;
      wire       high_hit;
      wire       low_pick;
      wire       high_pick;
      wire       take_high;
      wire [1:0] winner;

      // Rank the stored lengths beside the compare
      assign low_second_longer  = length_reg[BASE+1] > length_reg[BASE];
      assign high_second_longer = length_reg[BASE+3] > length_reg[BASE+2];
      assign high_longer[0]     = length_reg[BASE+2] > length_reg[BASE];
      assign high_longer[1]     = length_reg[BASE+2] > length_reg[BASE+1];
      assign high_longer[2]     = length_reg[BASE+3] > length_reg[BASE];
      assign high_longer[3]     = length_reg[BASE+3] > length_reg[BASE+1];

      // Pick within each pair, then between the pairs
      assign low_hit            = match_next[BASE] || match_next[BASE+1];
      assign high_hit           = match_next[BASE+2] || match_next[BASE+3];
      assign low_pick           = match_next[BASE+1] && (!match_next[BASE] || low_second_longer);
      assign high_pick          = match_next[BASE+3] && (!match_next[BASE+2] || high_second_longer);
      assign take_high          = high_hit && (!low_hit || high_longer[{high_pick, low_pick}]);
      assign winner             = take_high ? {1'b1, high_pick} : {1'b0, low_pick};

      always @(posedge clk) begin
        group_hit_reg[grp]    <= low_hit || high_hit;
        group_length_reg[grp] <= length_reg[BASE+winner];
        group_class_reg[grp]  <= class_reg[BASE+winner];
      end
    end
  endgenerate

  // Pick the longest group winner, lower group on a tie
  always @* begin
    for (e = 0; e < GROUPS; e = e + 1) begin
      node_hit[GROUPS-1+e]    = group_hit_reg[e];
      node_length[GROUPS-1+e] = group_length_reg[e];
      node_class[GROUPS-1+e]  = group_class_reg[e];
    end
    for (n = GROUPS - 2; n >= 0; n = n - 1) begin
      if (node_hit[2*n+2] && (!node_hit[2*n+1] || node_length[2*n+2] > node_length[2*n+1])) begin
        node_length[n] = node_length[2*n+2];
        node_class[n]  = node_class[2*n+2];
      end else begin
        node_length[n] = node_length[2*n+1];
        node_class[n]  = node_class[2*n+1];
      end
      node_hit[n] = node_hit[2*n+1] || node_hit[2*n+2];
    end
    class_code_next = node_hit[0] ? node_class[0] : {CLASS_W{1'b0}};
  end

  always @(posedge clk) begin
    class_code_reg <= class_code_next;
  end

endmodule

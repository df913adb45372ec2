// Exact table bucket array

`include "dfc_defs.vh"

module dfc_exact_table #(
    parameter BUCKETS = 1024
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               read_en,
    input  wire                               write_en,
    input  wire                               vis_write_en,
    input  wire [        $clog2(BUCKETS)-1:0] index,
    input  wire [   $clog2(`DFC_EX_WAYS)-1:0] way,
    input  wire [             `DFC_EXE_W-1:0] entry,
    input  wire [                        1:0] vis_we,
    input  wire [                        1:0] vis_val,
    input  wire                               view_copy,
    input  wire                               view_copy_epoch,
    input  wire                               latch_load,
    input  wire [          `DFC_EX_KEY_W-1:0] key,
    output wire [           `DFC_EX_WAYS-1:0] way_equal,
    output wire [         2*`DFC_EX_WAYS-1:0] way_vis,
    output wire [`DFC_EX_WAYS*`DFC_EXE_W-1:0] word,
    output wire [`DFC_EX_WAYS*`DFC_EXE_W-1:0] latch_word
);

  localparam INDEX_W = $clog2(BUCKETS);
  localparam WAYS = `DFC_EX_WAYS;
  localparam WAY_W = $clog2(WAYS);
  localparam WORD_W = WAYS * `DFC_EXE_W;
  localparam VIS_W = 2 * WAYS;
  localparam COL_W = INDEX_W / 2;
  localparam ROW_W = INDEX_W - COL_W;
  localparam ROWS = 1 << ROW_W;
  localparam COLS = 1 << COL_W;

  reg     [BUCKETS*VIS_W-1:0] vis_reg;
  reg     [BUCKETS*VIS_W-1:0] vis_kept;
  reg     [BUCKETS*VIS_W-1:0] vis_written;
  reg     [        VIS_W-1:0] vis_set;
  reg     [        VIS_W-1:0] vis_value;
  reg     [         ROWS-1:0] row_hit;
  reg     [         COLS-1:0] col_hit;
  reg     [        VIS_W-1:0] vis_read_reg;
  reg     [       WORD_W-1:0] latch_reg;
  reg     [       WORD_W-1:0] write_word;
  integer                     bucket;
  integer                     w;
  integer                     e;

  // Merge the new entry into the latched word
  always @* begin
    write_word = latch_reg;
    write_word[way*`DFC_EXE_W+:`DFC_EXE_W] = entry;
  end

  dfc_ram_sp #(
      .DEPTH(BUCKETS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (read_en || write_en),
      .we   (write_en),
      .addr (index),
      .wdata(write_word),
      .wmask({WORD_W{1'b1}}),
      .rdata(word)
  );

  // Keep the word a write will merge into
  always @(posedge clk) begin
    if (write_en) begin
      latch_reg <= write_word;
    end else if (latch_load) begin
      latch_reg <= word;
    end
  end

  assign latch_word = latch_reg;

  // Form the bit enables of the addressed way, the same for every bucket
  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      for (e = 0; e < 2; e = e + 1) begin
        vis_set[2*w+e]   = vis_write_en && (way == w[WAY_W-1:0]) && vis_we[e];
        vis_value[2*w+e] = vis_val[e];
      end
    end
  end

  // Decode the bucket as a row and a column
  always @* begin
    for (bucket = 0; bucket < ROWS; bucket = bucket + 1) begin
      row_hit[bucket] = index[INDEX_W-1:COL_W] == bucket[ROW_W-1:0];
    end
    for (bucket = 0; bucket < COLS; bucket = bucket + 1) begin
      col_hit[bucket] = index[COL_W-1:0] == bucket[COL_W-1:0];
    end
  end

  // Prepare each bucket's next view with and without the write, so that the
  // decoded index only selects between them. A view copy in the same cycle
  // copies the written value.
  always @* begin
    for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
      vis_kept[bucket*VIS_W+:VIS_W] = view_copy ?
          copy_view(vis_reg[bucket*VIS_W+:VIS_W], view_copy_epoch) : vis_reg[bucket*VIS_W+:VIS_W];
      vis_written[bucket*VIS_W+:VIS_W] = (vis_reg[bucket*VIS_W+:VIS_W] & ~vis_set) |
          (vis_value & vis_set);
      if (view_copy) begin
        vis_written[bucket*VIS_W+:VIS_W] =
            copy_view(vis_written[bucket*VIS_W+:VIS_W], view_copy_epoch);
      end
    end
  end

  // Hold the views in one flat vector, because the layout flow refuses an
  // inferred memory over 4,096 bits.
  always @(posedge clk) begin
    if (rst) begin
      vis_reg <= {(BUCKETS * VIS_W) {1'b0}};
    end else begin
      for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
        vis_reg[bucket*VIS_W+:VIS_W] <= (row_hit[bucket/COLS] && col_hit[bucket%COLS]) ?
            vis_written[bucket*VIS_W+:VIS_W] : vis_kept[bucket*VIS_W+:VIS_W];
      end
    end
  end

  // Sample visibility beside the RAM read
  always @(posedge clk) begin
    if (rst) begin
      vis_read_reg <= {VIS_W{1'b0}};
    end else if (read_en) begin
      vis_read_reg <= vis_reg[index*VIS_W+:VIS_W];
    end
  end

  assign way_vis = vis_read_reg;

  // Compare every way with the key
  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_way
      assign way_equal[g] = word[g*`DFC_EXE_W+`DFC_EXE_KEY+:`DFC_EX_KEY_W] == key;
    end
  endgenerate

  function [VIS_W-1:0] copy_view;
    input [VIS_W-1:0] vis;
    input source;
    integer i;
    begin
      copy_view = vis;
      for (i = 0; i < WAYS; i = i + 1) begin
        copy_view[2*i+!source] = vis[2*i+source];
      end
    end
  endfunction

endmodule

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

  reg     [ VIS_W-1:0] vis_reg      [0:BUCKETS-1];
  reg     [ VIS_W-1:0] vis_read_reg;
  reg     [WORD_W-1:0] latch_reg;
  reg     [WORD_W-1:0] write_word;
  integer              bucket;
  integer              e;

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

  // Visibility flops. A write sets single bits, so it needs no read of the
  // array, and a view copy in the same cycle copies the written value.
  always @(posedge clk) begin
    if (rst) begin
      for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
        vis_reg[bucket] <= {VIS_W{1'b0}};
      end
    end else if (view_copy) begin
      for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
        vis_reg[bucket] <= copy_view(
            write_view(
                vis_reg[bucket], vis_write_en && index == bucket[INDEX_W-1:0], way, vis_we, vis_val
            ),
            view_copy_epoch
        );
      end
    end else if (vis_write_en) begin
      for (e = 0; e < 2; e = e + 1) begin
        if (vis_we[e]) begin
          vis_reg[index][2*way+e] <= vis_val[e];
        end
      end
    end
  end

  // Sample visibility beside the RAM read
  always @(posedge clk) begin
    if (rst) begin
      vis_read_reg <= {VIS_W{1'b0}};
    end else if (read_en) begin
      vis_read_reg <= vis_reg[index];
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

  function [VIS_W-1:0] write_view;
    input [VIS_W-1:0] vis;
    input hit;
    input [WAY_W-1:0] view_way;
    input [1:0] view_we;
    input [1:0] view_val;
    integer i;
    begin
      write_view = vis;
      for (i = 0; i < 2; i = i + 1) begin
        if (hit && view_we[i]) begin
          write_view[2*view_way+i] = view_val[i];
        end
      end
    end
  endfunction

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

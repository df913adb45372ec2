// Exact table stash

`include "dfc_defs.vh"

module dfc_exact_stash (
    input  wire                                clk,
    input  wire                                rst,
    input  wire [           `DFC_EX_KEY_W-1:0] key,
    input  wire                                write_en,
    input  wire                                vis_write_en,
    input  wire [   $clog2(`DFC_EX_STASH)-1:0] index,
    input  wire [              `DFC_EXE_W-1:0] entry,
    input  wire [                         1:0] vis_we,
    input  wire [                         1:0] vis_val,
    input  wire                                view_copy,
    input  wire                                view_copy_epoch,
    output wire [           `DFC_EX_STASH-1:0] key_equal,
    output wire [         2*`DFC_EX_STASH-1:0] vis,
    output wire [`DFC_EX_STASH*`DFC_EXE_W-1:0] entries,
    output wire [ $clog2(`DFC_EX_STASH+1)-1:0] count
);

  localparam STASH = `DFC_EX_STASH;
  localparam VIS_W = 2 * STASH;
  localparam COUNT_W = $clog2(STASH + 1);

  reg     [STASH*`DFC_EXE_W-1:0] entry_reg;
  reg     [           VIS_W-1:0] vis_reg;
  reg     [           VIS_W-1:0] vis_next;
  reg     [           STASH-1:0] key_equal_reg;
  reg     [           VIS_W-1:0] vis_sample_reg;
  reg     [         COUNT_W-1:0] count_reg;
  reg     [         COUNT_W-1:0] count_next;
  integer                        i;

  // Store an entry
  always @(posedge clk) begin
    if (write_en) begin
      entry_reg[index*`DFC_EXE_W+:`DFC_EXE_W] <= entry;
    end
  end

  assign entries = entry_reg;

  // Write visibility, then copy the view
  always @* begin
    vis_next = vis_reg;
    for (i = 0; i < 2; i = i + 1) begin
      if (vis_write_en && vis_we[i]) begin
        vis_next[2*index+i] = vis_val[i];
      end
    end
    if (view_copy) begin
      for (i = 0; i < STASH; i = i + 1) begin
        vis_next[2*i+!view_copy_epoch] = vis_next[2*i+view_copy_epoch];
      end
    end
  end

  // Count entries visible in either epoch
  always @* begin
    count_next = {COUNT_W{1'b0}};
    for (i = 0; i < STASH; i = i + 1) begin
      count_next = count_next + {{(COUNT_W - 1) {1'b0}}, |vis_next[2*i+:2]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vis_reg   <= {VIS_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      vis_reg   <= vis_next;
      count_reg <= count_next;
    end
  end

  assign count = count_reg;

  // Compare the key a cycle ahead of the table ways
  always @(posedge clk) begin
    for (i = 0; i < STASH; i = i + 1) begin
      key_equal_reg[i] <= entry_reg[i*`DFC_EXE_W+`DFC_EXE_KEY+:`DFC_EX_KEY_W] == key;
    end
  end

  // Sample visibility with the compare, as the tables do beside their read
  always @(posedge clk) begin
    if (rst) begin
      vis_sample_reg <= {VIS_W{1'b0}};
    end else begin
      vis_sample_reg <= vis_reg;
    end
  end

  assign key_equal = key_equal_reg;
  assign vis       = vis_sample_reg;

endmodule

// Counter bank

`include "dfc_defs.vh"

module dfc_counter_bank #(
    parameter COUNTERS = 4096
) (
    input wire clk,
    input wire rst,

    input wire                        in_count,
    input wire                        in_read,
    input wire                        in_clear,
    input wire [$clog2(COUNTERS)-1:0] in_index,
    input wire [      `DFC_LEN_W-1:0] in_len,

    output wire        rsp_valid,
    output wire [63:0] rsp_packets,
    output wire [63:0] rsp_bytes
);

  localparam INDEX_W = $clog2(COUNTERS);
  localparam COUNT_W = 64;
  localparam PAIR_W = 2 * COUNT_W;
  localparam LEN_W = `DFC_LEN_W;
  localparam HIGH_W = COUNT_W - LEN_W;

  // Reset copies
  wire                rst_unit;
  wire                rst_written;

  // Stage 1: RAM read
  reg                 op_1_reg;
  reg                 read_1_reg;
  reg                 clear_1_reg;
  reg  [ INDEX_W-1:0] index_1_reg;
  reg  [   LEN_W-1:0] len_1_reg;

  // Stage 2: forwarding select
  reg                 op_2_reg;
  reg                 read_2_reg;
  reg                 clear_2_reg;
  reg  [ INDEX_W-1:0] index_2_reg;
  reg  [   LEN_W-1:0] len_2_reg;
  reg                 written_2_reg;
  reg  [  PAIR_W-1:0] base_2;
  wire                prev_match_2;

  // Stage 3: add
  reg                 op_3_reg;
  reg                 read_3_reg;
  reg                 clear_3_reg;
  reg  [ INDEX_W-1:0] index_3_reg;
  reg  [   LEN_W-1:0] len_3_reg;
  reg  [  PAIR_W-1:0] base_3_reg;
  reg                 prev_match_3_reg;
  wire [ COUNT_W-1:0] old_packets_3;
  wire [ COUNT_W-1:0] old_bytes_3;
  wire [     LEN_W:0] bytes_low_3;
  wire [  HIGH_W-1:0] bytes_carry_3;
  wire [     LEN_W:0] packets_low_3;
  wire [  HIGH_W-1:0] packets_carry_3;
  wire [ COUNT_W-1:0] bytes_sum_3;
  wire [ COUNT_W-1:0] packets_sum_3;
  reg  [  PAIR_W-1:0] new_3;

  // Stages 4 and 5: write back, respond and forward
  reg                 op_4_reg;
  reg  [ INDEX_W-1:0] index_4_reg;
  reg  [  PAIR_W-1:0] value_4_reg;
  reg  [  PAIR_W-1:0] loop_4_reg;
  reg                 rsp_valid_4_reg;
  reg  [  PAIR_W-1:0] rsp_4_reg;
  reg                 op_5_reg;
  reg  [ INDEX_W-1:0] index_5_reg;
  reg  [  PAIR_W-1:0] value_5_reg;

  reg  [COUNTERS-1:0] written_reg;
  wire                read_enable;
  wire [  PAIR_W-1:0] ram_rdata;

  // Copy the port reset for the pipeline, and again for the written flags
  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_GROUP_DEPTH - `DFC_RST_UNIT_DEPTH)
  ) u_rst_written (
      .clk    (clk),
      .rst_in (rst_unit),
      .rst_out(rst_written)
  );

  // Stage valids
  always @(posedge clk) begin
    if (rst_unit) begin
      op_1_reg        <= 1'b0;
      op_2_reg        <= 1'b0;
      op_3_reg        <= 1'b0;
      op_4_reg        <= 1'b0;
      op_5_reg        <= 1'b0;
      rsp_valid_4_reg <= 1'b0;
    end else begin
      op_1_reg        <= in_count || in_read;
      op_2_reg        <= op_1_reg;
      op_3_reg        <= op_2_reg;
      op_4_reg        <= op_3_reg;
      op_5_reg        <= op_4_reg;
      rsp_valid_4_reg <= op_3_reg && read_3_reg;
    end
  end

  // Stage data
  always @(posedge clk) begin
    read_1_reg       <= in_read;
    clear_1_reg      <= in_read && in_clear;
    index_1_reg      <= in_index;
    len_1_reg        <= in_len;

    read_2_reg       <= read_1_reg;
    clear_2_reg      <= clear_1_reg;
    index_2_reg      <= index_1_reg;
    len_2_reg        <= len_1_reg;
    written_2_reg    <= written_reg[index_1_reg];

    read_3_reg       <= read_2_reg;
    clear_3_reg      <= clear_2_reg;
    index_3_reg      <= index_2_reg;
    len_3_reg        <= len_2_reg;
    base_3_reg       <= base_2;
    prev_match_3_reg <= prev_match_2;

    index_4_reg      <= index_3_reg;
    loop_4_reg       <= new_3;
    index_5_reg      <= index_4_reg;
    value_5_reg      <= value_4_reg;
  end

  // Load only for an operation so that synthesis keeps the loop copy apart
  always @(posedge clk) begin
    if (op_3_reg) begin
      value_4_reg <= new_3;
    end
  end

  always @(posedge clk) begin
    if (op_3_reg && read_3_reg) begin
      rsp_4_reg <= {old_bytes_3, old_packets_3};
    end
  end

  // Mark written entries
  always @(posedge clk) begin
    if (rst_written) begin
      written_reg <= {COUNTERS{1'b0}};
    end else if (op_4_reg) begin
      written_reg[index_4_reg] <= 1'b1;
    end
  end

  // Skip the read when stage 4 writes the same word, because the RAM would
  // return the value before that write. Stage 2 takes the value from stage 4.
  assign read_enable = op_1_reg && !(op_4_reg && (index_4_reg == index_1_reg));

  dfc_ram_1r1w #(
      .DEPTH(COUNTERS),
      .WIDTH(PAIR_W)
  ) u_ram (
      .clk  (clk),
      .rst  (rst_written),
      .ren  (read_enable),
      .raddr(index_1_reg),
      .rdata(ram_rdata),
      .wen  (op_4_reg),
      .waddr(index_4_reg),
      .wdata(value_4_reg)
  );

  // Pick the newest value in flight
  assign prev_match_2 = op_3_reg && (index_3_reg == index_2_reg);

  always @* begin
    base_2 = written_2_reg ? ram_rdata : {PAIR_W{1'b0}};
    if (op_5_reg && (index_5_reg == index_2_reg)) begin
      base_2 = value_5_reg;
    end
    if (op_4_reg && (index_4_reg == index_2_reg)) begin
      base_2 = value_4_reg;
    end
  end

  // Count, clear or keep. The loop reads its own copy of the stage 4 value
  // because value_4_reg also drives every RAM row and the forwarding.
  assign old_packets_3 = prev_match_3_reg ? loop_4_reg[0+:COUNT_W] : base_3_reg[0+:COUNT_W];
  assign old_bytes_3 = prev_match_3_reg ? loop_4_reg[COUNT_W+:COUNT_W] :
      base_3_reg[COUNT_W+:COUNT_W];

  // Add into the low bits and carry into the rest. The increments are
  // written as prefix ANDs because synthesis builds a ripple chain from a
  // plus sign behind a late carry.
  assign bytes_low_3 = {1'b0, old_bytes_3[0+:LEN_W]} + {1'b0, len_3_reg};
  assign bytes_carry_3 = {HIGH_W{bytes_low_3[LEN_W]}} & ones_below(old_bytes_3[LEN_W+:HIGH_W]);
  assign bytes_sum_3 = {old_bytes_3[LEN_W+:HIGH_W] ^ bytes_carry_3, bytes_low_3[LEN_W-1:0]};

  // Count the packet
  assign packets_low_3 = {1'b0, old_packets_3[0+:LEN_W]} + {{LEN_W{1'b0}}, 1'b1};
  assign packets_carry_3 = {HIGH_W{packets_low_3[LEN_W]}} & ones_below(
      old_packets_3[LEN_W+:HIGH_W]
  );
  assign packets_sum_3 = {old_packets_3[LEN_W+:HIGH_W] ^ packets_carry_3, packets_low_3[LEN_W-1:0]};

  always @* begin
    if (clear_3_reg) begin
      new_3 = {PAIR_W{1'b0}};
    end else if (read_3_reg) begin
      new_3 = {old_bytes_3, old_packets_3};
    end else begin
      new_3 = {bytes_sum_3, packets_sum_3};
    end
  end

  assign rsp_valid   = rsp_valid_4_reg;
  assign rsp_packets = rsp_4_reg[0+:COUNT_W];
  assign rsp_bytes   = rsp_4_reg[COUNT_W+:COUNT_W];

  // Bit i is set when every bit below i is set, from byte-wide groups
  function [HIGH_W-1:0] ones_below;
    input [HIGH_W-1:0] value;
    reg [HIGH_W/8-1:0] byte_ones;
    reg run;
    integer i;
    integer j;
    begin
      ones_below = {HIGH_W{1'b0}};
      for (j = 0; j < HIGH_W / 8; j = j + 1) begin
        byte_ones[j] = &value[8*j+:8];
      end
      for (i = 0; i < HIGH_W; i = i + 1) begin
        run = 1'b1;
        for (j = 0; j < i / 8; j = j + 1) begin
          run = run & byte_ones[j];
        end
        for (j = 8 * (i / 8); j < i; j = j + 1) begin
          run = run & value[j];
        end
        ones_below[i] = run;
      end
    end
  endfunction

endmodule
